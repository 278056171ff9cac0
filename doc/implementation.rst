Implementation
==============

Synthesis of the front end
--------------------------

The array build's front end is ``spt_qrd`` and ``spt_rot``. Each came to about 530,000 cells in
``make synth``, nearly as many as the other units of the array top together, and the QR unit was as
large as the rotation although it has a quarter of its MAC lanes. Both run about an hour in the flow,
most of it in ABC, so their parts were sized with a generic Yosys synthesis that keeps the hierarchy:
``read_slang`` of the array file list with ``SPT_ASAP7_MACROS``, ``synth -noabc -run :fine``, then
``memory_map``, ``techmap`` with the flow's Kogge-Stone carry map and ``stat``. Its gates and flops
are counted per instance, and the RAM macros count as one cell each.

In ``spt_qrd`` the MAC lanes and the pivot unit hold almost four fifths of the cells. The lanes form
the 64 real products of 16 complex MACs a cycle, which is their job, and the pivot unit has another
32 multipliers for the column norm and the scaling of q. The following were out of proportion to
their job and were changed:

- Every product of the lanes had its own carry-propagate adder and register, and two more adders
  formed the update term and the dot sum. Each part (real or imaginary) of a lane is now one sum of
  two products with the rounding half of an update, reduced in one carry-save tree. An update takes
  -r.re and -r.im, formed once for all lanes, so that a dot and an update use the same sums. The
  update operand r is kept once instead of once per lane.
- The pivot multipliers were 25 x 25 bits with a 50-bit product, where a square of a 24-bit entry
  and a 24-bit entry times the 19-bit reciprocal both fit 24 x 24 bits.
- The q rounding added a variable rounding half at 50 bits ahead of the shift. The product is now
  shifted by one bit less, clamped, and incremented at 17 bits, which gives the same q.
- The slot record took five R entries a cycle from the 8 x 8 array of entries through the
  permutation, five 64-to-1 selections of 48 bits. The entries are now gathered one a cycle into a
  beat register. This starts once the permutation is complete, as before, and ends before the last
  level constant arrives except at eight layers, where the last write moves by 4 cycles.

The load's 16 squares a beat are registered ahead of their sum. A sum of all 16 in the squaring
stage was tried and missed setup by 572.4 ps from the channel read data in
``make sta DESIGN=spt_qrd_load``, so the load is unchanged.

In ``spt_rot`` the 64 lanes are nearly the whole unit. Each lane's two products of each part are now
summed in the product stage, as in the QR lanes, which removes half of the product registers.

Every change keeps every output bit. The unit testbenches compare both units with the bit-exact model.

.. list-table:: Generic cells of ``spt_qrd`` by part
   :header-rows: 1

   * - Part
     - Cells before
     - Cells after
     - Change
   * - ``spt_qrd_lanes``
     - 254,324
     - 232,439
     - one sum of two products per part, shared r
   * - ``spt_qrd_pivot``
     - 223,268
     - 194,055
     - 24 x 24-bit multipliers, q rounded after the shift
   * - ``spt_qrd_load``
     - 40,297
     - 40,297
     -
   * - ``spt_lvlconst``
     - 38,533
     - 38,533
     -
   * - ``spt_qrd_out``
     - 21,841
     - 9,739
     - R entries gathered one a cycle
   * - ``spt_qrd_seq``
     - 13,698
     - 13,698
     -
   * - ``spt_qrd_sqrt``
     - 11,362
     - 11,362
     -
   * - ``spt_qrd_arb``
     - 5,582
     - 5,582
     -
   * - ``spt_qrd``, own logic and two RAMs
     - 3,300
     - 3,300
     -
   * - whole unit
     - 612,205
     - 549,005
     -

.. list-table:: Generic cells of ``spt_rot`` by part
   :header-rows: 1

   * - Part
     - Cells before
     - Cells after
     - Change
   * - ``spt_rot_mac``
     - 613,364
     - 606,492
     - one sum of two products per part
   * - ``spt_rot_arb``
     - 1,185
     - 1,185
     -
   * - ``spt_rot``, own logic and the Q buffer RAM
     - 10,917
     - 10,917
     -
   * - whole unit
     - 625,466
     - 618,594
     -

The cycle counts of ``make unit UNIT=spt_qrd`` are unchanged at 187 cycles from group start to the
last write at 4 layers and rose from 472 to 476 cycles at 8 layers, against the specification's 200
and 640. ``make unit UNIT=spt_rot`` still rotates one element every max(4, n) cycles.

Neither unit has been through ``make synth`` to its netlist on the changed RTL, so neither has a
flow cell count or a timing figure after the change. Three parts of ``spt_qrd`` were synthesized and
timed alone, each with the port delays of ``syn/constraint.sdc`` on its own ports, which are stricter
than the paths they have inside the unit.

.. list-table:: Parts of ``spt_qrd`` timed alone (``make synth DESIGN=<part>``, then ``make sta DESIGN=<part>``)
   :header-rows: 1

   * - Part
     - Setup WC
     - Hold BC
     - Worst setup endpoint
   * - ``spt_qrd_seq``
     - +261.4 ps
     - +38.5 ps
     - ``down_sq_q``, the squared magnitude of a dot result
   * - ``spt_qrd_sqrt``
     - +109.8 ps
     - +38.5 ps
     - ``sqrt_rem_q``, the partial remainder of the root
   * - ``spt_qrd_out``
     - +1462.8 ps
     - +38.5 ps
     - ``rs_beat_data_q``, the gathered R entries

What remains large is the arithmetic the units are specified with: 64 products of 24 x 16 bits a
cycle in the QR lanes, 256 products of 16 x 16 bits a cycle in the rotation, and the pivot unit's 32
products of 24 x 24 bits. The pivot products duplicate the lanes' multipliers. They could be taken
out by running the norm and the q scaling on the lanes, which are idle while q is scaled, but a norm
pass on the lanes would cost about five cycles a pivot step, and the 4-layer figure leaves 13 cycles for
all four steps.

A hierarchical flow synthesis of ``spt_top_array`` keeps ``spt_engine``, ``spt_qrd`` and
``spt_rot`` as black boxes, each synthesized once on its own (``ENGINE_WORK``, ``QRD_WORK`` and
``ROT_WORK`` name their folders when they differ from ``SYN_WORK``). ``make sta-model`` writes a
liberty model of each at both corners and checks it against its flat netlist at every port, and
``make sta DESIGN=spt_top_array`` links the three models.
