Spinetail-MIMO implementation
=============================

The block is implemented with the stock OpenROAD flow on ASAP7 from one configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). There is one clock of 2,604 ps
(384 MHz), and the port delays split every path between two units at the port, as given under Port
budgets. Synthesis
reads the RTL with slang (``SYNTH_ARGS = -noabc``), and with an empty ``ADDER_MAP_FILE`` arithmetic
maps through the generic flow rather than the platform's adder cells. With ``SPT_ASAP7_MACROS`` defined, the RAM wrapper maps every array of more than
4,096 bits to the platform's ``fakeregfile`` and ``fakeram7`` macros, which have no simulation models
of their own, so ``dv/netlist`` holds behavioural ones. The wrapper's unit test runs once on its
flop arrays and once on these models (``make unit UNIT=spt_ram UNIT_MACROS=1``), with masked writes.

Every figure below names the make target that measured it. A figure that is not given was not
measured on the current RTL. Figures of commits before the port budgets below were measured with a
maximum delay of a quarter of the period at every port, a minimum input delay of a tenth of the
period and a minimum output delay of 0.

Flow targets
------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Target
     - Result
   * - ``make synth DESIGN=<unit>``
     - netlist of one unit in ``build/syn``
   * - ``make synth DESIGN=spt_top_array``, ``make synth DESIGN=spt_top_reduced``
     - the engine netlist first, then the top around it as a black box, stopping at the top's netlist
   * - ``make synth-glue DESIGN=<unit>``
     - netlist of a unit's own logic, with its layout parts as black boxes
   * - ``make sta DESIGN=<design>``
     - setup, hold, recovery and removal at the slow and the fast corner of a netlist without
       wires, failing on a missing or negative slack
   * - ``make sta-model``
     - a setup and a hold liberty model of ``spt_engine``, ``spt_qrd`` and ``spt_rot`` at each
       corner, each checked against its flat netlist
   * - ``make pnr DESIGN=<unit>``, ``make pnr``
     - layout of one unit or of every unit, each checked by ``scripts/pnr_report.py``
   * - ``make netsim-synth``
     - the reduced build at ``NETSIM_ENGINES`` engines (default 1)
   * - ``make netsim``
     - reset from X and a replayed harness test on that netlist in Icarus

.. list-table:: Variables of the flow targets
   :header-rows: 1
   :widths: 24 18 58

   * - Variable
     - Default
     - Meaning
   * - ``DESIGN``
     - ``spt_top_array``
     - unit, part or top to synthesize, time or lay out
   * - ``SYN_WORK``
     - ``build/syn``
     - synthesis folder
   * - ``ENGINE_WORK``
     - ``SYN_WORK``
     - folder of the engine netlist that a top is synthesized and timed around
   * - ``QRD_WORK``, ``ROT_WORK``
     - ``SYN_WORK``
     - folders of the ``spt_qrd`` and ``spt_rot`` netlists of the array top
   * - ``SYN_KEEP_UNITS``
     - empty
     - 1 keeps the unit netlists that exist when a top is synthesized
   * - ``STA_ENGINE``
     - ``model``
     - ``model`` links a top against the engine's liberty models, ``netlist`` against 16 flat netlists
   * - ``PNR_CORES``
     - 3
     - threads of one layout
   * - ``PNR_PARTS_<unit>``
     - see the Makefile
     - parts laid out in place of the unit
   * - ``PNR_OVERSIZE``
     - see the Makefile
     - units and parts that ``make pnr`` fails at once, past the layout size
   * - ``PNR_PARAMS_<part>``
     - see ``syn/config.mk``
     - module parameters of a part that is synthesized and laid out at a reduced size
   * - ``NETSIM_ENGINES``
     - 1
     - engines of the netlist-simulation build

Port budgets
------------

Every unit and part is constrained by ``syn/constraint.sdc`` alone, so the budgets of a path that
crosses a unit boundary must add up to one period. Every data input has a maximum delay of half the
period (1,302 ps) and every output a maximum delay of half the period, so the logic ahead of a port
and the logic behind it have one period together. Every input has a minimum delay of 30 ps, the
clock-to-q delay of a flop at BC (29.7 ps for ``DFFHQNx1`` and 34.4 ps for ``DFFASRHQNx1`` into a
small load), and every output a minimum delay of -30 ps. A unit thus promises that its outputs
change no earlier than 30 ps after the clock edge, which is all that its receivers count on. An
output driven from a flop keeps that promise without hold buffers, and a receiver's hold repair
covers the rest. A unit's reset port has a minimum of 45 ps instead, because it is driven from the
unit's reset copy (``DFFASRHQNx1``, 70.2 ps at WC and 34.4 ps at BC) and one minimum serves both
corners: before layout the port drives the flops through no buffer, and the removal time of the set
pin at WC is 42.8 ps. At BC the removal time is at most 25.8 ps, below the copy's own delay.

The delays are taken from the clock at the first edge-triggered flop of the design
(``-reference_pin``), because the top balances the clock at the flops of all units and not at their
clock ports. With ideal clocks, before clock-tree synthesis, this adds nothing. In a layout an input
is launched at that flop's clock latency, so the hold repair of an input path covers the skew inside
the unit and the hold time of its register, not the whole insertion delay. A first layout of
``spt_desc`` with the delays taken at the clock port left -139.2 ps of hold at BC after the
repair of clock-tree synthesis, at ``rd_entry_s1_q`` behind the read request inputs.

A combinational path from an input port to an output port gets no time from two half-period
budgets. Such paths of the units and parts that are laid out or timed alone were found from the RTL
(every output's combinational fan-in, with flops and RAMs cut). Each output on one of them has a
maximum delay of a quarter of the period instead of a half, which gives the path a quarter of the
period, for the reason in the table below. The inputs are listed for the record, because the output
delay holds for every path to the output. A path through one of them takes a quarter of a period
more than the cycle by the unit budgets, so it is bounded only where one netlist holds both of its
ends, in ``make sta`` of the unit or of the top. Every other output of these designs comes from
flops.

.. list-table:: Combinational port-to-port paths and their reasons
   :header-rows: 1
   :widths: 22 40 38

   * - Design
     - Outputs (from inputs)
     - Reason
   * - ``spt_top_array``, ``spt_top_reduced``, ``spt_csr``
     - ARREADY (AWVALID, WVALID)
     - a write that arrives with a read is served first
   * - ``spt_desc``
     - both read grants (both read requests)
     - the two read ports share one RAM port and are granted in the cycle of the request
   * - ``spt_egress``
     - ``egr_eng_res_ready_o`` (``eng_egr_res_valid_i``)
     - an engine result is taken in the cycle it is offered
   * - ``spt_rstore``
     - head valid, slot room, issue ready and load valid (``cfg_i``)
     - a flushed tenant's bits fall in the cycle of the flush
   * - ``spt_sched``
     - issue valid, tenant and reorder entry (``cfg_i``, ``sto_sch_issue_ready_i``)
     - the issue goes out in the cycle the store is ready, never for a flushed tenant
   * - ``spt_ingress``
     - stream valid, drop, release, close and a-priori room bits (``cfg_i``, ``rot_ing_elem_pop_i``)
     - a flushed or disabled tenant's bits follow the control registers in their cycle
   * - ``spt_ingress_ant_stream``, ``spt_ingress_chan``
     - close, drop, record, cover, element and lookup outputs (the tracker's current and next job,
       the channel's coverage and the flush bits), and the a-priori read and pop (the rotation's
       read and pop)
     - a beat is judged against the current and next job in the cycle it arrives
   * - ``spt_ingress_ant_table``
     - candidate, coverage and a-priori acceptance outputs (the stream's write and candidate slot)
     - the element table answers in the cycle of the write
   * - ``spt_ingress_jobs``, ``spt_ingress_track``
     - lookup and fetch takes, fetched job, close valid, fetch request (requests, grants, flush)
     - requests are taken, and descriptor reads returned, in their cycle
   * - ``spt_ingress_rec``
     - slot write enable and commit (``record_cancel_i``)
     - a cancel from the front end stops the record's writes and commit in its cycle
   * - ``spt_qrd``, ``spt_qrd_load``
     - channel and descriptor reads, Q and slot writes and commits, matrix pop (``cfg_i``,
       ``sto_slot_avail_i``)
     - a flushed tenant's requests fall in the cycle of the flush
   * - ``spt_qrd_seq``
     - level constant, square-root start and Q-pass outputs (dot and root results)
     - the sequencer passes the results on in their cycle
   * - ``spt_rot``
     - element pop and antenna read (``cfg_i``, ``ing_rot_elem_valid_i``)
     - an offered element is read and popped in its cycle, never for a flushed tenant
   * - ``spt_rot_arb``
     - grant (request, hold)
     - a request is granted in its cycle
   * - ``spt_tse_load``
     - header and last-beat outputs (the store's load beat)
     - the load header is passed on in the cycle the store offers it
   * - ``spt_tse_ctx``
     - list insert valid and path (the partial-distance child)
     - a child is offered to the list in the cycle it leaves the pipeline
   * - ``spt_rts``, ``spt_rts_seq``, ``spt_rts_lambda``, ``spt_rts_row``, ``spt_rts_apri``
     - list read, pick, class, layer and grant outputs (the engine's phase, kill, list count and leaf,
       the row request)
     - the search sequencer follows the engine in its cycle, and the metric store is granted in the
       cycle of the request

``spt_llr``, ``spt_engine``, ``spt_tse``, ``spt_tse_list``, ``spt_tse_apri``, the two parts of
``spt_tse_pd`` and the other parts of ``spt_qrd`` have none.

Reset tree
----------

The release of ``rst_n`` is synchronized by two flops (``u_rst_sync`` in ``spt_core``) and then
registered once more for each unit by ``spt_rst_copy``, which is cleared by ``rst_n`` itself and loads
the synchronized reset at every edge. Like the synchronizer's second flop, a copy sees ``rst_n``
rise while its input is still low, so that release needs no timing. The copies of ``spt_csr``, ``spt_desc``, ``spt_ingress``, ``spt_qrd`` and ``spt_rot``
sit in ``spt_core``, those of ``spt_rstore``, ``spt_sched`` and ``spt_egress`` in ``spt_backend``, and
those of ``spt_tse``, ``spt_rts`` and ``spt_llr`` in each ``spt_engine``. Each copy drives exactly one
unit's ``rst_n`` port, so the synchronizer's net has 56 loads in the array build (54 in the reduced
build), every unit leaves reset on the third rising edge after ``rst_n`` rises, and each unit's
reset tree starts at a flop. ``spt_backend`` and ``spt_engine`` take both ``rst_n`` and the
synchronized reset (``sync_rst_n``) for their copies.

The ready outputs come from these copies and from flops. Every TREADY is the ingress copy's output.
Each tenant-ready bit is the room bit of its stream in ``spt_ingress`` (a flop, or in the array
build for the a-priori stream logic of its flops and the flush bits) and the tenant's enable and flush bits of ``spt_csr``,
combined in ``spt_core``. AWREADY, WREADY and ARREADY are the register file's copy and its
handshake state, also combined in ``spt_core``, and ARREADY also falls with AWVALID or WVALID as
listed above. A ready output therefore rises in the cycle in which the logic behind it leaves reset.

Recovery and removal are checked everywhere that setup and hold are:

- ``make sta`` times them at both corners and prints the worst slack of each, which the target
  parses as it does setup and hold. In a top and in ``spt_engine`` the trees from the copies are
  ideal, because they are unbuffered before layout, and the nets from the synchronizer and from
  ``rst_n`` to the copies are timed as they stand.
- ``make sta-model`` writes them into the models as the setup and hold of ``rst_n``.
- A layout takes ``rst_n`` as a port with the common budgets. The flow buffers its tree with the
  other high-fanout nets and checks recovery and removal at every step, and ``syn/pnr_signoff.tcl``
  writes the worst recovery and removal slack of each corner.

``make sta`` and ``scripts/pnr_report.py`` fail when a recovery or removal figure is missing or
negative, except in a design without a reset port. The copies and their nets to the units' ports are
outside every layout and are timed only by ``make sta`` of a top.

Synthesis
---------

The full-size design is synthesized hierarchically. ``spt_engine`` (one ``spt_tse`` with its
``spt_rts`` and ``spt_llr``) is synthesized once as its own netlist, and each top is synthesized
around it as a black box (``SYNTH_BLACKBOXES=spt_engine``). A top's run stops at its netlist,
because the flow's database step cannot read the black box's parameter. ``ENGINE_WORK`` names the
engine's folder when it differs from ``SYN_WORK``, for example
``make synth DESIGN=spt_top_array SYN_WORK=build/syn_array ENGINE_WORK=build/syn_engine``. The flow
makes each unit's netlist depend on every file of the build's list, so any change in ``rtl/``
synthesizes the units again. ``SYN_KEEP_UNITS=1`` keeps the unit netlists that exist, and must only
be given when the units' own RTL is unchanged.

Cells and area are taken from the synthesis statistics and include the macros at their liberty
area. A top's figures leave out its sixteen engines.

.. list-table:: Synthesis of the tops and units
   :header-rows: 1
   :widths: 28 14 12 10 12 24

   * - Design
     - Cells
     - Area (um^2)
     - Macros
     - Peak memory
     - Target
   * - ``spt_engine`` (one of 16)
     - 324,481
     - 46,660
     - 79
     - 1.59 GB
     - ``make synth DESIGN=spt_engine``
   * - ``spt_top_reduced`` without its engines
     - 237,819
     - 73,723
     - 286
     - 1.46 GB
     - ``make synth DESIGN=spt_top_reduced``
   * - ``spt_top_array`` without its engines, ``spt_qrd`` and ``spt_rot``
     - 280,770
     - 91,651
     - 336
     - 1.91 GB
     - ``make synth DESIGN=spt_top_array``
   * - ``spt_qrd``
     - 540,604
     - 73,309
     - 24
     - 2.25 GB
     - ``make synth DESIGN=spt_qrd``
   * - ``spt_rot``
     - 526,813
     - 73,309
     - 32
     - 2.29 GB
     - ``make synth DESIGN=spt_rot``
   * - ``spt_llr``
     - 23,384
     -
     -
     -
     - ``make synth DESIGN=spt_llr``
   * - ``spt_desc``
     - 14,583
     - 6,298
     - 56
     -
     - ``make synth DESIGN=spt_desc``

The reduced build comes to 16 x 231,258 + 157,070 = 3.86 million cells and about 629,000 um^2.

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

``make unit UNIT=spt_qrd`` measures 187 cycles from group start to the last write at 4 layers and
471 cycles at 8 layers, the same on seeds 1 to 16, against the specification's 200 and 640.
``make unit UNIT=spt_rot`` still rotates one element every max(4, n) cycles.

Both units are synthesized from the current RTL and timed whole under Timing below. Each part of
``spt_qrd`` was also synthesized and timed alone, with the port delays of ``syn/constraint.sdc`` on
its own ports. These delays are pessimistic where
another part's flop drives the port, as at ``dot_r_i`` of the sequencer (the lanes' ``dot_r_s5``)
and ``perm_i`` of the output stage (the sequencer's ``perm_q``). The load's channel read data and
the arbiter's quantum are inputs of the unit and keep the same delay there. The lanes, the pivot
unit, the load, the sequencer and the square root were pipelined after the runs marked as earlier
RTL, as described under Setup margin of the QR unit below. The lanes and the pivot unit are past
50,000 cells alone and have not been synthesized again.

.. list-table:: Parts of ``spt_qrd`` timed alone (``make synth DESIGN=<part>``, then ``make sta DESIGN=<part>``)
   :header-rows: 1

   * - Part
     - Setup WC
     - Hold BC
     - Worst setup path
   * - ``spt_qrd_lanes``, earlier RTL
     - +354.2 ps
     - +38.5 ps
     - ``x_re_s1`` to ``lane_re_s2``, the lane product sum
   * - ``spt_qrd_pivot``, earlier RTL
     - +223.7 ps
     - +38.5 ps
     - ``half_s4`` to ``norm_acc_q``, the norm accumulation
   * - ``spt_qrd_load``
     - +1036.0 ps
     - +38.5 ps
     - ``col_acc_q`` to itself, the column sum
   * - ``spt_lvlconst``, earlier RTL
     - +1069.4 ps
     - +38.5 ps
     - ``rd_s2`` to ``rd_sq_s3``, the squared diagonal
   * - ``spt_qrd_seq``
     - +587.3 ps
     - +38.5 ps
     - ``dot_r_i`` input to ``down_re_q``, the low half of the square of a dot result
   * - ``spt_qrd_sqrt``
     - +1303.3 ps
     - +38.5 ps
     - ``root_q`` to ``sqrt_rem_q``, one radix-8 root iteration
   * - ``spt_qrd_out``
     - +1462.8 ps
     - +38.5 ps
     - ``perm_i`` input to ``rs_beat_data_q``, the gathered R entries
   * - ``spt_qrd_arb``
     - +729.8 ps
     - +43.5 ps
     - ``quantum_i`` input to ``deficit_q``

What remains large is the arithmetic the units are specified with: 64 products of 24 x 16 bits a
cycle in the QR lanes, 256 products of 16 x 16 bits a cycle in the rotation, and the pivot unit's 32
products of 24 x 24 bits. The pivot products duplicate the lanes' multipliers. They could be taken
out by running the norm and the q scaling on the lanes, which are idle while q is scaled, but a norm
pass on the lanes would cost about five cycles a pivot step, and the 4-layer figure leaves 13 cycles
for all four steps.

A hierarchical flow synthesis of ``spt_top_array`` keeps ``spt_engine``, ``spt_qrd`` and
``spt_rot`` as black boxes, each synthesized once on its own (``ENGINE_WORK``, ``QRD_WORK`` and
``ROT_WORK`` name their folders when they differ from ``SYN_WORK``). ``make sta-model`` writes a
liberty model of each at both corners and checks it against its flat netlist at every port, and
``make sta DESIGN=spt_top_array`` links the three models.

Timing
------

``make sta DESIGN=<design>`` times a netlist without wires with ``syn/sta_stitched.tcl`` at two
corners, the RVT SS libraries (WC) and the RVT FF libraries (BC), with the port delays of
``syn/constraint.sdc``. It checks setup and hold at each corner and prints, for each of the four
checks, the worst slack and its endpoint on one line (``setup WC worst slack 248.3 ps at <pin>``).
It prints the worst recovery and removal slack of each corner in the same form, and the setup and
hold lines include these checks. The target fails when any of these eight lines is missing or cannot
be parsed, or when any slack is negative, and a design without a reset port may report recovery and
removal as ``none``. It also reports the worst endpoint slack of each unit in the four setup and hold
checks and the worst setup and hold path into it. Registers and macros that no unit pattern of the
Makefile matches are reported together as ``other``. The reset is timed as given under Reset tree.

A top is linked against a liberty model of each black-box unit at each corner
(``STA_ENGINE=model``), because sixteen flat engine netlists need about 16 GB in OpenSTA.
``make sta-model`` writes the models with OpenSTA's ``write_timing_model`` (``syn/sta_model.tcl``),
two at each corner, and checks them at every port against the unit's flat netlist
(``syn/sta_model_check.tcl``), the setup model in setup slack and the hold model in hold slack. The
check fails where the model's slack is larger than the flat netlist's by more than 0.01 ps, the
rounding of the tables, or smaller by more than ``STA_MODEL_TOLERANCE`` (1 ps). A top reads the
setup model of each corner with ``read_liberty -max`` and the hold model with ``read_liberty -min``.

The extracted model carries only the longest delay of each output arc, which is optimistic for hold.
The hold model (``<unit>_<corner>_min.lib``) therefore has every output delay table lowered by the
difference between the longest and the shortest path of its arc at its corner, and the setup model
(``<unit>_<corner>_max.lib``) keeps the extracted tables. The clock-to-output paths are searched
with the input delays moved out of reach, because an output that an input port also drives has its
longest path from that port. Without this, the arcs of 10 control outputs of ``spt_qrd`` (such as
``qrd_sto_slot_wr_en_o``, which ``cfg_i`` also drives) kept their longest delay, up to 96.3 ps above the
shortest. A model with an output arc whose paths are not found is not written.

The models leave out the following, which the flat unit runs cover or which is not reported:

- paths inside each unit, timed by ``make sta DESIGN=<unit>`` on the flat netlist
- the slew at the unit inputs, because the model's constraints are taken at an ideal input slew

The combinational cells of a flattened netlist lose their unit's name, so the registers and macros
of each unit are counted here, and whole units are sized in the synthesis and layout tables.

.. list-table:: Timing of ``spt_engine`` (``make synth DESIGN=spt_engine`` and ``make sta DESIGN=spt_engine``, RTL of commit ff56248)
   :header-rows: 1
   :widths: 22 20 14 11 11 11 11

   * - Unit
     - Registers and macros
     - Their area (um^2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``spt_tse``
     - 21,487
     - 10,333
     - +253.3 ps
     - +79.8 ps
     - +1480.9 ps
     - +14.1 ps
   * - ``spt_rts``
     - 5,816
     - 6,412
     - +232.7 ps
     - +67.2 ps
     - +1464.7 ps
     - +20.7 ps
   * - ``spt_llr``
     - 3,073
     - 1,121
     - +381.1 ps
     - +96.7 ps
     - +1553.4 ps
     - +46.1 ps
   * - whole engine
     - 307,470 (all cells)
     - 44,808 (all cells)
     - +232.7 ps
     - +67.2 ps
     - +1464.7 ps
     - +14.1 ps

The engine is held to at least a tenth of the period (260.4 ps) of setup slack at WC before layout,
to leave room for the wires. On commit ff56248, whose engine RTL is the one on this landing, it has
+232.7 ps and misses that margin. Synthesis took 15 min 17 s with a peak of 1.48 GB while other
builds shared the machine. The worst path runs from the a-priori bit register of the search
sequencer (``u_rts.u_seq.apri_bit_o``) into the reach register of ``spt_rts_apri`` (``reach_o``),
whose RTL the commit did not change. The commit gives the center scale its exponent. On the same
netlist the center flops of stage 3 (``center_o``) have +430.1 ps, ``square_o`` +331.8 ps, the energy
terms +336.7 ps and ``increment_s5`` +253.3 ps from the cross term. On commit f6aaeef, with the
24-bit center scale, the engine had +283.7 ps on the same path of ``spt_rts_apri``. Commit
f6aaeef writes the prefix adder of the partial-distance parts as masked vector operations in place
of a loop over the bits, which Yosys shows equal to the loop form and to a plain add at every width
used, dense and sparse. The engine had +335.5 ps on commit 3323385 with the loop form. A split of
``spt_tse_ctx`` into two parts, shown equal to it by a Yosys equivalence check, gave +217.0 ps on
the stage-4 energy terms of ``spt_tse_pd_terms``, whose RTL it did not touch, so the split was taken
back. The margin moves with the mapping in this way. Commit e0b9edb differs from commit 3323385 only
in the form of the two partial-sum adds of stage 2, and on its netlist (306,540 cells) the engine
had +255.3 ps, from the registered cross term (``cross_o``) through stage 4 into ``increment_s5``,
with ``product_q`` at +261.9 ps. Neither path passes through those adds. On commit 792e4a8 the
engine had +274.0 ps, and a query on that netlist gave these register groups:

.. list-table:: Worst setup path into register groups of ``spt_engine`` at WC (RTL of commit 792e4a8)
   :header-rows: 1
   :widths: 46 14 40

   * - Endpoint
     - Slack
     - Start
   * - ``u_tse.u_pd.u_terms.sym_re_s1``, ``sym_im_s1``
     - +274.0 ps
     - ``u_tse.tse_phase_o``
   * - ``u_rts.u_apri.product_q``
     - +305.8 ps
     - ``u_rts.u_seq.class_layer_q``
   * - ``u_tse.u_pd.u_terms.low_sum_s2``
     - +321.4 ps
     - ``u_tse.u_pd.u_terms.sym_im_s1``
   * - ``u_tse.u_pd.u_child.increment_s5``
     - +324.3 ps
     - ``u_tse.u_pd.u_terms.cross_o``
   * - ``u_llr.delta_m1``
     - +324.7 ps
     - ``u_llr.walk_bit_q``
   * - ``u_tse.u_pd.u_terms.energy_term_o``
     - +374.7 ps
     - ``u_tse.u_pd.u_terms.lc_s3``
   * - ``u_tse.u_pd.u_terms.high_sum_s2``
     - +386.8 ps
     - ``u_tse.u_apri.rd_part_q``
   * - ``u_tse.radius_q``
     - +402.7 ps
     - ``u_tse.u_pd.u_child.increment_s5``
   * - ``u_tse.u_list.best_o``
     - +465.4 ps
     - ``u_tse.u_pd.u_child.increment_s5``
   * - ``u_rts.u_apri.class2_o``
     - +472.9 ps
     - ``u_rts.u_apri.product_q``

The margin is thin, and the slack of a path moves by more than 100 ps between netlists when other
RTL changes, because the generic mapping gives the arithmetic a new gate structure. ``spt_llr`` did
not change between commits bb80e65, e348ff3 and 792e4a8, and its worst path had +358.2 ps, +223.9 ps
and +324.7 ps on their netlists.

The partial-distance pipeline has been reworked four times for this margin. On the RTL of commit
bb5c03e, with plain multiplies and chained sums in stage 1, the engine had +111.8 ps at WC at
``high_sum_s2[30]``, and the a-priori class-2 compare of ``spt_rts_apri`` (``class2_o``) followed
at +179.0 ps. Stage 1 then took the carry-save tree of shifted Rs parts described in the
microarchitecture (spt_engine), and ``spt_rts_row`` registered the flagged layer beside its
products. On commit c98c853 the sums had +509.0 ps and the class-2 compare +603.6 ps, but the count
of negated shifts, formed at issue, failed with -182.3 ps. With the count formed in stage 1
(commit bb80e65, 307,898 cells), the engine had +99.2 ps into the decoded shifts (``re_digits_s1``
and ``im_digits_s1``). That path ran from a context's phase through the issue round robin and the
symbol selection, where one gate with 29 loads took 745.3 ps, and then through the decoding. The
next paths, at +221.2 ps to +255.4 ps, ran from ``increment_s5`` through the ripple add of stage 5
into the list (``best_o``, ``ml_index_o`` and the metric registers) and the radius (``radius_q``),
and through the ripple adds of stage 4 into ``increment_s5`` at +246.3 ps.

Commit e348ff3 registers the symbols at issue and decodes them in stage 1 without a carry, and forms
the scaled sums of stage 4 and both sums of stage 5 with a Kogge-Stone adder. On its netlist
(303,802 cells) the path into the registered symbols had +920.9 ps and the list +416.1 ps, but the
engine had +184.1 ps into the energy terms of stage 3 (``energy_term_o``), whose carry-save sum
ended in a ripple add, with four more groups from +223.9 ps to +252.7 ps in ``spt_llr``,
``spt_rts_apri`` and stage 4. Commit 792e4a8 gives the energy terms the same adder.

With the same seeds, ``make unit UNIT=spt_engine SEEDS="1 2 3 4"`` prints the same output on commit
792e4a8 as on the engine RTL of commit bb5c03e. The array harness passes ``top_bringup``,
``top_qam_mixed``, ``top_qam_sweep_8``, ``top_accuracy_16qam``, ``top_accuracy_256qam`` and
``top_apri_random``, and the rest of the test lists, the reduced build and the layout were not run.

The worst path was in ``spt_tse`` at +250.5 ps on an earlier netlist (RTL of commit 95ba67d). It
started at a context's phase (``phase_q``), ran through the issue round robin to the selected
context, took that context's depth and layer count, formed the sorted layer and selected its QAM
order, and ended at the allowed points of the first pipeline stage (``op_s1``) after the constraint
mask. One inverter with 25 loads, which synthesis left without a buffer, took 729.0 ps of it. Each
context now keeps these fields in a register beside its depth (``level_q``), described in the
microarchitecture (spt_engine), so the issue step only selects them. No path into ``op_s1`` is
among the worst setup endpoints at WC that ``make sta`` lists. Setup at BC rose from +1365.9 ps, and
hold is unchanged at both corners. With the same seeds, ``make unit UNIT=spt_engine SEEDS="1 2 3 4"``
prints the same cycle count for every scenario and the same phase counts as before the change, while
the checker compares ``level_q`` with the fields formed from the depth in every cycle from the search
to the results. The array harness passes ``top_bringup``, ``top_qam_mixed``, ``top_qam_sweep_8``,
``top_list_sweep``, ``top_sparse_sweep``, ``top_budget_list``, ``top_budget_rts``,
``top_apri_random``, ``top_apri_wide``, ``top_apri_budget_mix``, ``top_accuracy_16qam`` and
``top_throughput``, and the rest of the test lists were not run. The engine gained 6,262 cells over
the 318,219 of the previous netlist (``make synth DESIGN=spt_engine``).

An earlier netlist had its worst path in ``spt_rts`` at +248.3 ps. It started at the
sequencer's context (``seq_ctx_q``), selected ``lambda_ml`` and ``thr_radius`` from the eight
contexts, and ran through a 37-bit subtraction and a comparison at each of the 64 bit positions into
the class registers (``class2_q``). The sequencer now registers ``lambda_ml + thr_radius``,
``lambda_ml + clip_radius`` and the valid bit positions once its context is picked, and each
position compares its metric with the one sum. The two class tests are equal because the 37-bit sum
cannot overflow. The registers are first read two cycles after the pick, and neither the header nor
the list of a context in its init or start phase changes, so no result or cycle moves.
``make unit UNIT=spt_engine`` prints the same cycle count for every scenario and the same phase
counts as before the change, and ``top_bringup``, ``top_qam_64``, ``top_accuracy_16qam`` and
``top_throughput`` pass on the array harness. The engine lost 9,762 cells.

The table of the array top below gives setup at WC and hold at BC, and the text after it the other
two checks.

.. list-table:: Timing of ``spt_top_reduced`` with 16 engine models (``make sta DESIGN=spt_top_reduced``, RTL of commit e590a6e, repeated with the same figures and cells on commit 5885a9b around the engine netlist of commit bb5c03e, where the engine models at their ports give +1159.9 ps of setup at WC)
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Setup WC
     - Hold BC
   * - ``spt_csr``
     - +1278.1 ps
     - +37.7 ps
   * - ``spt_desc``
     - +779.6 ps
     - +19.2 ps
   * - ``spt_ingress``
     - +96.2 ps
     - +19.8 ps
   * - ``spt_rstore``
     - +135.3 ps
     - +1.4 ps
   * - ``spt_sched``
     - +815.8 ps
     - +30.9 ps
   * - ``spt_egress``
     - +946.6 ps
     - +19.6 ps
   * - 16 engine models, at their ports
     - +1233.7 ps
     - +81.4 ps
   * - the reset synchronizer
     - +2474.8 ps
     - +30.8 ps

The whole top meets setup with +96.2 ps at WC and +1075.9 ps at BC, and hold with +54.9 ps at WC
and +1.4 ps at BC. Synthesis gives 237,819 cells without the engines and peaks at 1.46 GB. The worst
setup path runs from ``s_axis_fe_tuser`` to the front-end room flops of the ingress
(``u_fe.room_o``). The worst hold path at both corners runs from a store flop
(``vec_push_apri_q``) straight to the write-data pins of the store's a-priori RAM, 51.4 ps against
the macro's flat hold time of 50.0 ps with ideal clocks and no wires. The top was synthesized with
``SYN_KEEP_UNITS=1`` around the engine netlist of commit a188b93, whose engine RTL is that of the
timed commit. The engine models were rebuilt from that netlist, and ``STA_ENGINE=netlist`` has not
been run. On the RTL before soft-input detection the top met setup with +130.5 ps and hold with
+19.2 ps.

On the RTL of commit efda496 (the engine netlist of commit e71c135), with the drop counters of the
input streams counted in the cycle after arrival, the reduced top gives 240,533 cells in
13.4 minutes with a peak of 1.46 GB (``make synth DESIGN=spt_top_reduced SYN_KEEP_UNITS=1``) and
meets setup with +155.2 ps at WC and +1095.1 ps at BC and hold with +54.9 ps at WC and +1.4 ps at
BC (``make sta DESIGN=spt_top_reduced`` passes). The worst setup path runs from ``s_axis_fe_tuser``
to the store's slot count (``slot_count_q``), and the worst hold path is the same as above. The
later RTL changes of the reduced build are inside the engine and a flush copy that only the array
build uses.

.. list-table:: Timing of ``spt_qrd`` alone (``make synth`` and ``make sta DESIGN=spt_qrd``, RTL of commit 588427a, repeated with the same figures and 541,232 cells on commits e590a6e and 95ba67d)
   :header-rows: 1
   :widths: 24 14 14 12 12 12 12

   * - Part
     - Registers and macros
     - Their area (um^2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``spt_qrd_arb``
     - 199
     - 75
     - +885.4 ps
     - +92.1 ps
     - +1440.8 ps
     - +43.3 ps
   * - ``spt_qrd_load``
     - 2,410
     - 879
     - +322.8 ps
     - +101.6 ps
     - +1504.9 ps
     - +50.0 ps
   * - ``spt_qrd`` own registers
     - 246
     - 90
     - +1332.4 ps
     - +96.0 ps
     - +1655.3 ps
     - +45.1 ps
   * - whole unit
     - 541,232 (all cells)
     - 73,400
     - +309.7 ps
     - +80.3 ps
     - +1126.2 ps
     - +28.2 ps

``spt_qrd`` meets setup with +309.7 ps at WC, at a pivot register. In the synthesis before, of
commit fc875be, the worst path ran from the quantum input (``cfg_i``), which has a quarter of the
period as its input delay, through the product of weight and quantum and the refill sum to the
deficit counter of the arbiter, with +254.0 ps, 6.0 ps short of the margin of 260 ps that the unit
is pipelined for. The arbiter now registers the product of weight and quantum, so a write of either
reaches the next refill one cycle later, and the arbiter keeps +885.4 ps. In the array top the
quantum comes from a flop of the csr. Every datapath part keeps at least +309.7 ps. Hold is met at
both corners, with +28.2 ps at the write data of the working-matrix buffers at BC. The unit grew from
497,150 cells before the split products to 540,113, to 540,604 with the third bit of the buffer
count, and to 541,232 with the registered product.

.. list-table:: Timing of ``spt_qrd`` alone on the earlier RTL (``make sta DESIGN=spt_qrd``)
   :header-rows: 1
   :widths: 28 24 16 16 16

   * - Part
     - Registers and macros
     - Their area (um^2)
     - Setup WC
     - Hold BC
   * - ``spt_qrd_lanes``
     - 7,144
     - 2,604
     - +57.9 ps
     - +49.2 ps
   * - ``spt_qrd_pivot``
     - 11,596
     - 4,227
     - +105.7 ps
     - +48.0 ps
   * - ``spt_qrd_load``
     - 2,107
     - 768
     - +129.1 ps
     - +50.8 ps
   * - ``spt_qrd_sqrt``
     - 447
     - 163
     - +130.7 ps
     - +39.2 ps
   * - ``spt_qrd_seq``
     - 1,140
     - 416
     - +141.5 ps
     - +40.3 ps
   * - ``spt_lvlconst``
     - 3,817
     - 1,392
     - +211.6 ps
     - +48.2 ps
   * - ``spt_qrd_arb``
     - 115
     - 44
     - +400.9 ps
     - +44.5 ps
   * - ``spt_qrd_out``
     - 4,566
     - 1,665
     - +1454.3 ps
     - +41.5 ps
   * - buffers (24 ``fakeregfile_64x64``)
     - 24
     - 5,504
     - +1493.8 ps
     - +28.2 ps
   * - ``spt_qrd`` own registers
     - 241
     - 88
     - +1459.3 ps
     - +45.4 ps
   * - whole unit
     - 497,150 (all cells)
     - 68,522
     - +57.9 ps
     - +28.2 ps

On the earlier RTL ``spt_qrd`` met setup with +57.9 ps and hold with +28.2 ps. The worst setup path
was the lane product sum of ``spt_qrd_lanes``, from ``x_re_s1`` to ``lane_im_s2``, the stage that
had +354.2 ps when the lanes were synthesized alone, and the worst hold path ended at the write data
of the working-matrix buffers.

In that netlist the read address of the working-matrix buffers is formed from ``issue_op_q`` in the
read cycle, and one OAI22x1 drives that address bit at all 24 macros without a buffer (120 fF,
777.0 ps). The path still met setup with +1493.8 ps. The liberty models of this netlist pass
``make sta-model`` at all 3,294 ports at both corners, with differences of at most 0.001 ps.

Setup margin of the QR unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``spt_qrd`` is past the layout size, so its slack before wires must also carry the wire delay that
no run here measures. It is pipelined for a setup margin of a tenth of the period (260 ps) at WC
before layout. In the earlier netlist every part with long arithmetic came out between +57.9 ps and
+211.6 ps, well below its slack alone, so the synthesis of the flat unit does not keep the margin
that a part shows alone. Each stage that formed a full product and its carry-propagate sum, or a
long selection followed by a subtraction, was therefore cut:

- The lanes register the four products of x conj(q) of each lane in halves, split at bit 8 of q,
  and form the lane sums and the dot group sums from the halves in the next stage, each as one
  carry-save tree. The dot and update latencies are unchanged.
- The pivot unit registers its 32 products in halves, split at bit 12 of the second operand. The
  norm group sums take the halves directly. The q products are summed in a stage of their own and
  rounded in the next, which delays q by one cycle.
- The sequencer registers the two squares of a dot result in halves, which the downdate and the
  pivot comparison subtract directly.
- The square root and the divider form the remainder of every digit at once and select one, instead
  of subtracting the selected multiple.
- The load squares a registered copy of the channel beat, because the read data arrives a quarter
  period into the cycle, and registers the beat sum ahead of the column sum.
- The square root's operands and the sequencer's load-time norms, QAM orders and first pivot load
  in every idle cycle. Only the state moves on the group start, which depends on the flush bits and
  slot availability at the unit's ports.

The schedule wins back the q cycle and more. The q pass starts in the cycle in which the reciprocal
is seen, and the dots of the step start three cycles later, under the q pass, where they used to wait
for its end. This saves three cycles in every pivot step with dots, nine at 4 layers and 21 at 8.
Every result is unchanged, and ``make unit UNIT=spt_qrd`` compares each group with the bit-exact
model.

The parts synthesized alone since the change are in the table of parts under Synthesis of the front
end. ``spt_lvlconst`` is unchanged, and its squared diagonal and scale products (24 x 24 and
24 x 17 bits, each with its sum in one stage) are now the longest products of the unit that are not
split. The flat unit keeps +418.1 ps there, and +361.8 ps overall, in the table above.

``spt_rot`` meets setup and hold alone on the RTL of commit a188b93, which carries the a-priori
block of each element through the rotation, as the table below gives, and with the same figures and
cells on commit 95ba67d. Its synthesis took 34 minutes
with a peak of 2.29 GB, and ``make sta DESIGN=spt_rot`` took 52 s with a peak of 2.0 GB. On the
RTL of commit fc875be, before the a-priori block, the unit had 516,947 cells and met setup with
+385.6 ps at WC and hold with +38.5 ps at BC, on the same worst setup path. The RAM wrapper maps its Q RAM of 128 rows of 2,048 bits to 32
``fakeregfile_128x64`` macros, one for each 64 bits of a row, and every row is written. The RAM
would be the same with three buffers, because the buffer index takes two address bits. On the RTL
with two buffers a tenant the RAM was 32 ``fakeregfile_64x64`` macros, and the unit met setup with
+379.1 ps and hold with +38.5 ps. The registers of the Q buffer states, pointers and metadata meet
setup with +661.2 ps at WC. Its antenna read tenant and beat come from flops, so the decode of the
column step does not reach the read port of the ingress.

.. list-table:: Timing of ``spt_rot`` alone (``make sta DESIGN=spt_rot``)
   :header-rows: 1
   :widths: 22 20 14 11 11 11 11

   * - Part
     - Registers and macros
     - Their area (um^2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``spt_rot_mac``
     - 7,460
     - 2,719
     - +343.6 ps
     - +102.3 ps
     - +1407.3 ps
     - +50.0 ps
   * - ``spt_rot_arb``
     - 50
     - 19
     - +638.6 ps
     - +105.6 ps
     - +1329.5 ps
     - +50.1 ps
   * - Q buffers (32 ``fakeregfile_128x64``)
     - 32
     - 8,806
     - +1248.9 ps
     - +210.4 ps
     - +1621.1 ps
     - +89.4 ps
   * - ``spt_rot``, own registers
     - 7,816
     - 2,851
     - +638.7 ps
     - +78.4 ps
     - +1333.9 ps
     - +36.3 ps
   * - whole unit
     - 526,813 (all cells)
     - 73,309
     - +343.6 ps
     - +78.4 ps
     - +1231.9 ps
     - +36.3 ps

The whole unit's worst hold path at both corners runs from ``ybuf_loaded_q[1]`` back to itself, and
its worst setup path at BC ends at the output ``rot_ing_ant_rd_en_o``. The own registers grew from
5,763 to 7,816 with the a-priori block.

The worst path starts at the y buffer select of a step (``step_ybuf_s1``), runs through the
selection of the 2,048 y bits, which the synthesis buffers, and ends in the lane products
(``u_mac.lane_im_s1[1186]``), through 47 gates with +343.6 ps at WC. That is 83.2 ps more than the
margin of 260 ps, and 42.0 ps less than before the a-priori block, with no change in the lanes.
The arbiter's worst path starts at the element tag input (``ing_rot_elem_i``) and runs through the
head classification and the grant to a deficit.

Under the half-period port budgets, ``make sta DESIGN=spt_rot`` on the RTL of commit 8c6a6af misses
setup at WC by 31.9 ps at one deficit register (``u_arb.deficit_q[46]``), on that path through the
tag difference, the request and the round-robin pick, and hold at BC by 1.9 ps at the Q buffer
write-data pins. Setup at BC (+581.2 ps), hold at WC (+2.2 ps), recovery (+1314.5 ps at WC,
+1309.0 ps at BC) and removal (+2.2 ps at WC, +19.2 ps at BC) are met.

The output ports and the nets of the Q buffer macros below were measured on the netlist of commit
fc875be and have not been measured again.

.. list-table:: Output ports of ``spt_rot`` driven through logic
   :header-rows: 1
   :widths: 30 46 24

   * - Output
     - Logic
     - Setup WC
   * - ``rot_ing_elem_pop_o``
     - last beat of the load, gated by the tenant's flush bit (``cfg_i``)
     - +1093.4 ps
   * - ``rot_ing_ant_rd_en_o``
     - load active or the tenant's element valid, gated by its flush bit
     - +1105.3 ps

These two are timed from an input port to an output port, with a quarter of the period outside the
unit at each end. That is stricter than the array top, where the flush bits come from a flop of the
csr and the element valid from a flop of the ingress through one gate. Every other output comes from
a flop through at most one inverter, with at least +1789.9 ps.

Apart from the clock, the reset and the Q buffer write inputs, the only nets of 32 pins or more are
the read address, the read enable and the write enable of the 32 Q buffer macros. They have no
buffer, because they leave the mapped logic. Each column bit of the read address comes from the step
counter through one INVx1 that drives 33 or 34 pins (about 161 fF), with a slew of up to 2,272.2 ps
and a delay of up to 1,055.6 ps. The paths through these nets meet setup with +1121.7 ps or more,
and their buffering is left to the layout flow.

``spt_rot_arb`` alone (``make synth`` and ``make sta DESIGN=spt_rot_arb``) meets setup with
+1039.1 ps and hold with +51.9 ps, with the port delays on its own ports. The own logic of
``spt_rot`` with ``spt_rot_mac`` as a black box
(``make synth-glue DESIGN=spt_rot PNR_PARTS_spt_rot=spt_rot_mac``) met setup with +926.9 ps and
hold with +38.5 ps on the RTL with two Q buffers a tenant, and was not run again. OpenSTA does not
read the parameter list of the black-box instance, so the list was removed from that netlist before
timing, and the paths into and out of the lanes are not timed there.

The job tracking of the ingress and the level constants were each synthesized and timed alone
(``make synth DESIGN=<part>``, then ``make sta DESIGN=<part>``), with the figures in the table
below, and each is under the layout size. On commit 14998cb the flush bits of ``spt_ingress_jobs``
reached the read address of the record macros through the round-robin search of the close
emitter. The close and lookup picks are now one-hot grants that select each tenant's fields last,
and a Yosys equivalence check shows every output and register equal to the search form. The worst
path left runs from ``flush_i`` through the close requests to ``lookup_take_o``, a port-to-port
path with a quarter of the period, and is 20.3 ps short of the margin of 260 ps. The next is
``ing_desc_close_valid_o`` with +528.9 ps. The close records now pass a register and two banks a
stream (see the microarchitecture), which left the macro count at 24. Since commit 1c72a8b each bank
word holds the records of a slot pair in two halves written by mask. Synthesis leaves the net from a
bank's half select to the 92 mask pins of its four macros unbuffered, so ``make sta`` fails there
before layout (-6,750.9 ps at WC and -4,999.6 ps at BC), and the layout buffers it and meets setup
(below). Outside the mask pins the worst setup path at WC has +236.4 ps, at a read-address pin of
the lookup stream's macros, by an OpenSTA query on the same netlist and constraints that is not
kept in the tree. ``make sta DESIGN=spt_ingress_track`` fails on hold at
the 126 write pins of its two list macros, which take the learn inputs straight from the ports, so
the input minimum of 30 ps is 20.0 ps short of the macro's hold time of 50 ps at both corners. A
register ahead of the write port would still miss at BC before layout, as in ``spt_rot_qbuf``, so
these pins are left to the hold repair of the layout. Its worst setup path runs from
``learn_tenant_i`` to the position register (``pos_q``), and that of ``spt_lvlconst`` is one
radix-4 step of the divider (``div_e1_q`` to ``div_rem_q``).

.. list-table:: Job tracking and level constants timed alone
   :header-rows: 1
   :widths: 22 16 9 9 9 9 13 13

   * - Part (commit)
     - Cells after synthesis
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC, BC
     - Removal WC, BC
   * - ``spt_ingress_track`` (14998cb)
     - 15,648 with 2 macros
     - +671.5 ps
     - +999.1 ps
     - -20.0 ps
     - -20.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
   * - ``spt_ingress_jobs`` with the search (14998cb)
     - 19,083 with 24 macros
     - +64.7 ps
     - +380.7 ps
     - +11.1 ps
     - +10.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
   * - ``spt_ingress_jobs`` (5e1ed3e)
     - 18,600 with 24 macros
     - +239.7 ps
     - +450.1 ps
     - +11.1 ps
     - +12.8 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
   * - ``spt_ingress_jobs`` (1c72a8b)
     - 19,628 with 24 macros
     - -6,750.9 ps
     - -4,999.6 ps
     - +11.1 ps
     - +10.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
   * - ``spt_ingress_rec`` (483525c)
     - 36,994 with 6 macros
     - +397.0 ps
     - +591.7 ps
     - -20.0 ps
     - -20.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
   * - ``spt_lvlconst`` (03c28a9)
     - 31,971
     - +938.3 ps
     - +1214.1 ps
     - +11.1 ps
     - +8.5 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps

The units and parts below were synthesized and timed alone under the half-period budgets, one at
a time, on the RTL of commit 5d0df28 (``make synth DESIGN=<design>``, then
``make sta DESIGN=<design>``). Against the earlier budgets a path from an input to a flop has half
a period in place of three quarters, and a port-to-port path a quarter in place of a half, so each
of these paths has 651 ps less. The worst path of ``spt_qrd_seq`` is the one in the table of parts
of ``spt_qrd`` above, which had +587.3 ps under the earlier budgets. Setup and hold are those of the
clock paths, and the asynchronous paths from ``rst_n`` are given as recovery and removal. Every hold
miss is a macro pin taken straight from an input port, where the input minimum of 30 ps is 20.0 ps
short of the macro's hold time of 50 ps at both corners, as in ``spt_ingress_track``. The worst path
is given for every failing check and for setup at WC below the margin of 260 ps.

.. list-table:: Units and parts timed alone under the half-period budgets (``make synth DESIGN=<design>`` and ``make sta DESIGN=<design>``, RTL of commit 5d0df28)
   :header-rows: 1
   :widths: 14 10 7 7 7 7 9 9 6 24

   * - Design
     - Cells after synthesis
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC, BC
     - Removal WC, BC
     - ``make sta``
     - Worst path
   * - ``spt_sched``
     - 13,577
     - -101.6 ps
     - +289.7 ps
     - +11.1 ps
     - +8.5 ps
     - +1314.5 ps, +1309.0 ps
     - +2.2 ps, +19.2 ps
     - FAIL
     - setup WC from the flush bits (``cfg_i``) through the contending tenants and the round-robin
       pick to ``sch_sto_issue_rob_o``, port to port, with 10 outputs negative, and +60.4 ps into
       ``node_credit_q`` from the weight through the product with the quantum
   * - ``spt_egress``
     - 31,774 with 96 macros
     - +77.0 ps
     - +366.5 ps
     - +11.1 ps
     - +8.5 ps
     - +1314.5 ps, +1309.0 ps
     - +2.2 ps, +19.2 ps
     - PASS
     - setup WC from ``eng_egr_res_valid_i`` through the round-robin pick of the arbiter to
       ``egr_eng_res_ready_o``, port to port
   * - ``spt_rstore``
     - 35,610 with 104 macros
     - +351.1 ps
     - +508.0 ps
     - -20.0 ps
     - -20.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
     - FAIL
     - hold from the slot write inputs (``fe_sto_slot_wr_*``) to the write address and data pins of
       the slot RAM macros, 1,136 pins at each corner
   * - ``spt_ingress_chan``
     - 7,034 with 16 macros
     - -175.6 ps
     - +248.9 ps
     - -20.0 ps
     - -20.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
     - FAIL
     - setup WC from ``cur_tag_i`` through the beat judgement, the matrix count and the close
       decision to the close record (``rec_o``), port to port, with 81 outputs negative, and
       +199.2 ps into ``state_q``; hold from ``qrd_ing_chan_rd_addr_i`` to the read address pins of
       the channel RAM macros, 96 pins
   * - ``spt_ingress_ant_table``
     - 37,607
     - -512.4 ps
     - +99.4 ps
     - +11.1 ps
     - +9.0 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
     - FAIL
     - setup WC from ``apri_unit_meta_i`` through its compare with every buffered element, the
       acceptance and its count to ``apri_accepted_o``, port to port, with 30 outputs negative
   * - ``spt_ingress_ant_stream``
     - 19,880 with 32 macros
     - -978.3 ps
     - -140.6 ps
     - -20.0 ps
     - -20.0 ps
     - +1314.5 ps, +1309.0 ps
     - +2.2 ps, +19.2 ps
     - FAIL
     - setup at both corners from ``flush_i`` through the beat judgement, the coverage of the
       completed element and the element count to ``elem_in_o``, port to port, with 69 outputs
       negative at WC, and +60.7 ps from ``rot_ing_ant_rd_tenant_i`` into the read address of the
       antenna RAM macros; hold from ``rot_ing_ant_rd_beat_i`` to those pins, 64 pins
   * - ``spt_tse_load``
     - 30,497
     - +355.5 ps
     - +510.9 ps
     - +17.2 ps
     - +8.5 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
     - PASS
     -
   * - ``spt_llr``
     - 32,897
     - +508.9 ps
     - +928.0 ps
     - +49.7 ps
     - +8.5 ps
     - +1314.5 ps, +1309.0 ps
     - +2.2 ps, +19.2 ps
     - PASS
     -
   * - ``spt_rts_seq``
     - 13,624
     - +88.7 ps
     - +387.0 ps
     - +33.3 ps
     - +8.5 ps
     - +1314.5 ps, +1309.0 ps
     - +2.2 ps, +19.2 ps
     - PASS
     - setup WC from ``tse_rts_leaf_ctx_i`` through the context's ML labels to ``leaf_differ_o``,
       port to port
   * - ``spt_qrd_seq``
     - 16,577
     - -63.7 ps
     - +383.2 ps
     - +11.1 ps
     - +8.5 ps
     - +1314.5 ps, +1309.0 ps
     - +2.2 ps, +19.2 ps
     - FAIL
     - setup WC from ``dot_r_i`` through the low half of the square of a dot result to
       ``down_re_q`` and ``down_im_q``, 18 flops
   * - ``spt_qrd_out``
     - 22,417
     - +861.0 ps
     - +1090.9 ps
     - +44.0 ps
     - +8.5 ps
     - +1317.8 ps, +1309.2 ps
     - +16.8 ps, +28.1 ps
     - PASS
     -

.. list-table:: Timing of ``spt_top_array`` with the engine, QR and rotation models (``make sta DESIGN=spt_top_array``, RTL of commit e590a6e)
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Setup WC
     - Hold BC
   * - ``spt_csr``
     - +1246.0 ps
     - +37.7 ps
   * - ``spt_desc``
     - +725.7 ps
     - +19.2 ps
   * - ``spt_ingress``
     - +17.4 ps
     - +7.5 ps
   * - ``spt_rstore``
     - +897.1 ps
     - +1.4 ps
   * - ``spt_sched``
     - +872.3 ps
     - +30.9 ps
   * - ``spt_egress``
     - +992.3 ps
     - +19.6 ps
   * - 16 engine models, at their ports
     - +1258.9 ps
     - +81.4 ps
   * - ``spt_qrd`` model, at its ports
     - +929.3 ps
     - +69.9 ps
   * - ``spt_rot`` model, at its ports
     - +536.5 ps
     - -1.7 ps
   * - the reset synchronizer
     - +2474.8 ps
     - +30.8 ps

``spt_engine`` (netlist of commit a188b93, whose engine RTL is that of e590a6e), ``spt_qrd`` and
``spt_rot`` (commit a188b93, the same rotation RTL) were synthesized with ``make synth
DESIGN=<unit>``, and the top around them with ``make synth DESIGN=spt_top_array SYN_KEEP_UNITS=1``,
which gives 280,770 cells and 91,651 um^2 without the three units and peaks at 1.9 GB. The array
build meets setup with +17.4 ps at WC and +1030.6 ps at BC, and hold at WC with +48.2 ps.
``make sta DESIGN=spt_top_array`` fails because hold at BC is missed by 1.7 ps (total -3,450.6 ps),
as on the RTL of commit fc875be.

On that RTL the worst setup path ran from ``s_axis_apri_tuser`` to the a-priori stream's entry of
the job FIFO in ``spt_ingress_jobs``, because the a-priori stream was not registered at the ingress
input. It is now registered as the antenna and channel streams are (see the microarchitecture).

On the RTL of commit 5885a9b, with the antenna buffer in two parts, the same QR and rotation
netlists and the engine netlist of commit bb5c03e, the top had 279,756 cells and gave setup
+37.9 ps at WC, from the tenant flush flop of ``spt_csr`` (``flush_q[0]``) to ``head_apri_q`` of the
antenna buffer. On the RTL of commit efda496, with the a-priori input register, the same path
family missed setup by 115.9 ps: ``flush_q[0]`` drives about 600 loads through one chain of
buffers, the last of which (1,037.5 ps) reached the rotation, whose element pop depends on the flush
within the cycle, and the pop went on through the antenna buffer's head candidate to
``head_disc_q``. Synthesis maps the top's logic against the ports of the black-box rotation, so it
saw two short paths where the timing sees one long one. The rotation now takes the flush from a
copy of its own in ``spt_csr`` (``csr_rot_flush_o``), stored inverted so that synthesis does not
merge it with ``flush_q``, and a checker assertion holds it equal to ``flush_q``.

On the RTL of commit dba8f54 (the QR and rotation netlists of commit 95ba67d, the engine netlist of
commit e71c135), ``make synth DESIGN=spt_top_array SYN_KEEP_UNITS=1`` gives 284,042 cells in
12.9 minutes with a peak of 1.99 GB, and the top meets setup with +41.9 ps at WC and +1240.5 ps at
BC and hold with +48.2 ps at WC. Hold at BC is the same -1.7 ps, so ``make sta`` fails. The worst
setup path now starts at the rotation's antenna read beat (``rot_ing_ant_rd_beat_o``), which the
rotation's model drives into 33 pins (162.9 fF) with a slew of 2,299.5 ps, and ends at
``keep_q`` of the ingress's a-priori block. Buffering that net is left to the layout flow. The
QR and rotation netlists were not synthesized again, and the rotation's arbiter and the QR's
arbiter now use the shared round-robin pick, which a Yosys equivalence check showed equal to the
loops they had. The engine's RTL changed after commit e71c135 (see the engine's timing above), and
its ports did not.

The hold miss is at the write-data pins of the Q buffer macros in ``spt_rot``. On that RTL those
pins were driven straight from the output flops of ``spt_qrd`` (``qrd_rot_q_wr_data_o``), whose
clock-to-output delay at BC is 48.3 ps against a hold time of 50.0 ps in the ``fakeregfile_128x64``
model, with ideal clocks and no wires, and no layout held both ends. The Q buffer is now the part
``spt_rot_qbuf``, a register ahead of the write port of the RAM wrapper, so the flops that drive
these pins are laid out with the macros (``make pnr DESIGN=spt_rot_qbuf``) and the hold repair of
that layout sees the path. Before layout it is still a flop into the same pins:
``make sta DESIGN=spt_rot_qbuf`` misses hold at them at BC by 2.0 ps, and at the read-address pins,
which come from its inputs, by 20.0 ps against the input minimum of 30 ps. ``make pnr
DESIGN=spt_rot_qbuf`` (commit 9bbd134) met hold after clock-tree synthesis with 5,075 hold buffers,
from -178.0 ps at the write-data pins before the repair: hold +19.9 ps at BC and +39.8 ps at WC,
setup +391.5 ps at WC and +769.0 ps at BC, recovery +1243.2 ps at WC and +1259.0 ps at BC, removal
+47.6 ps at WC and +45.0 ps at BC. Global routing ended without overflow. The run was stopped in the
second pass of detailed routing, after a first pass that ended with 2,940 violations at
15.7 GB, so the part has no routed result. The second layout (commit 14998cb, 3 cores) repeated
clock-tree synthesis exactly and ended global routing without overflow, with setup +380.7 ps at WC
and hold +19.9 ps at BC and +39.9 ps at WC after 782 more hold buffers at 474 endpoints. Its
detailed router was killed by the kernel for lack of memory at 15.3 GB, halfway through its first
pass, while two syntheses and the helpers' builds ran beside it. The part is listed after these two
attempts. A column is read at least two cycles after the commit of its matrix, so writing it one
cycle later changes no read, and ``make unit UNIT=spt_rot`` passes.

On the RTL of this landing the units' netlists were made again and the tops timed against their
models. ``make sta DESIGN=spt_engine`` passes on commit 14998cb with setup +302.2 ps at WC (into the
product register of ``spt_rts_apri``) and +946.9 ps at BC, hold +11.1 ps at WC and +8.1 ps at BC,
and 306,565 cells. ``make sta DESIGN=spt_qrd`` passes on the same commit with setup +165.7 ps at WC,
from the weight bits of ``cfg_i`` at half a period to the quantum credit of the QR's arbiter, and
hold +2.2 ps at WC and +8.5 ps at BC (545,549 cells). The models of the three units pass ``make
sta-model``. ``make sta DESIGN=spt_top_reduced`` (top of commit 5d0df28, 272,312 cells with the
engines as black boxes) fails setup at WC by 446.4 ps, from ``s_axis_fe_tuser`` at half a period to
the store's slot count, because the front-end stream enters without an input register, and hold by
20.0 ps at both corners at the write-address pins of the front end's row RAM, which take the input
ports straight. ``make sta DESIGN=spt_top_array`` (283,342 cells with the three units as black
boxes) fails setup at WC by 49.0 ps at the ``apri_tenant_ready`` outputs, which are formed within
the cycle from the a-priori tracker's current-job fields through the room count of the a-priori
buffer, with setup +600.9 ps at BC, hold +11.1 ps at WC and +1.4 ps at BC at the write-data pins of
the store's a-priori RAM, and recovery and removal met in both tops (removal +16.8 ps at WC). Every
unit's worst path ending inside the array top meets setup, the tightest the ingress with +35.2 ps,
with the rotation's model made from its netlist of commit 8c6a6af (the same top figures with that of
14998cb). An OpenSTA query on the same netlists (not kept in the tree) found the paths from a flop
to a flop of each top's own logic met, with setup +230.5 ps (reduced) and +35.4 ps (array) at WC and
hold +1.4 ps at BC in both, so both misses sit at the block's own ports. The constraint file gives
those ports the same half period as a unit's, and the specification states no budget for them.

The antenna and channel streams pass through an input register, and the antenna buffer's write
port is registered as well, because the tenant bits of TUSER select among every per-tenant table of
the ingress and synthesis leaves such nets without buffers. The models of ``spt_engine``,
``spt_qrd`` and ``spt_rot`` pass ``make sta-model`` at all 928, 3,295 and 3,473 ports at both
corners, with differences of at most 0.003 ps. The run of ``make sta DESIGN=spt_top_array``,
models included, took 7 minutes and 1.6 GB.

Layout
------

``make pnr DESIGN=<unit>`` takes one unit alone through the flow in ``build/pnr/<unit>``, and
``make pnr`` takes every unit from the array build's file list. Each run ends with
``scripts/pnr_report.py``, which passes the unit only with every net routed, no router DRC violation,
and no negative setup, hold, recovery or removal slack at WC or BC on the parasitics extracted from
the routes.

The layouts in the table below ran under the earlier port budgets. Under the current ones, with the
RTL of commit 0111418, two units were laid out. ``spt_csr`` passes (constraint file of commit
d5bd502, whose feedthrough exception counted the clock latency against ARREADY's path, which is
stricter than the current form): 17,286 cells, 2,313.7 um^2, setup +246.6 ps at WC and +429.9 ps at
BC, hold +36.1 ps at WC and +22.5 ps at BC, recovery +726.3 ps at WC and +1005.7 ps at BC, removal
+52.6 ps at WC and +51.9 ps at BC, 0 DRC and 0 unrouted nets, in 36 minutes with 2 cores. Its hold
repair after clock-tree synthesis added one buffer. ``spt_desc`` fails. With the delays taken at its
clock port it was stopped in clock-tree synthesis, whose hold repair ended at -139.2 ps at BC after
393 buffers. With the delays taken at a flop, the repair met hold with 1,581 buffers, and after
clock-tree synthesis it had setup +33.7 ps at WC (at ``desc_ing_rd_gnt_o``, under the earlier form of
the feedthrough exception), hold +10.0 ps at BC, recovery +819.4 ps at WC and +1055.3 ps at BC, and
removal +41.8 ps at WC and +26.9 ps at BC, with the reset tree buffered from ``rst_n``. Its global
routing then ended with 118 overflows (``GRT-0116``), so its layout has no routed result.
``spt_ingress_track`` passes on the RTL of commit 14998cb (``make pnr DESIGN=spt_ingress_track``,
3 cores, 1 h 5 min, 7.3 GB peak): 15,286 cells and 2 macros, 2,416.7 um^2, setup +275.8 ps at WC
and +786.0 ps at BC, hold +41.4 ps at WC and +9.7 ps at BC, recovery +957.5 ps at WC and
+1127.7 ps at BC, removal +41.4 ps at WC and +40.4 ps at BC, 0 DRC and 0 unrouted nets. Its hold
repair met the list macros' write pins, which ``make sta`` before layout fails by 20.0 ps.
``spt_ingress_jobs`` passes on the RTL of commit 1c72a8b, with the records of a slot pair in the two
halves of a bank word (laid out from commit 70e872b, 3 cores beside other builds, 1 h 7 min, 8.0 GB
peak): 21,751 cells and 24 macros, 5,060.0 um^2, setup +101.8 ps at WC and +394.5 ps at BC, hold
+28.8 ps at WC and +25.2 ps at BC, recovery +846.8 ps at WC and +1055.5 ps at BC, removal +39.5 ps
at WC and +42.3 ps at BC, 0 DRC and 0 unrouted nets. Its repair buffered the mask nets that
``make sta`` finds unbuffered before layout.
``spt_ingress_rec`` passes on the RTL of commit 483525c, with the record commit in the cycle before
record-done and its cancel path as a feedthrough (3 cores, 1 h 6 min, 11.4 GB peak): 37,867 cells and
6 macros, 5,830.0 um^2, setup +299.3 ps at WC and +557.5 ps at BC, hold +26.9 ps at WC and +2.2 ps
at BC, recovery +1101.7 ps at WC and +1188.8 ps at BC, removal +49.6 ps at WC and +43.4 ps at BC,
0 DRC and 0 unrouted nets. Its hold repair met the row RAM's write pins, which ``make sta`` before
layout fails by 20.0 ps. No ECO or metal change was used for either part.
``spt_lvlconst`` passes on the RTL of commit 5d0df28 (3 cores,
45 min, 9.6 GB peak): 30,958 cells, 4,444.4 um^2, setup +676.9 ps at WC and +1121.3 ps at BC, hold
+42.7 ps at WC and +30.1 ps at BC, recovery +1045.3 ps at WC and +1154.9 ps at BC, removal +42.7 ps
at WC and +34.4 ps at BC, 0 DRC and 0 unrouted nets.

Units under about 40,000 cells after synthesis are laid out whole at 40 % utilization and a
placement density of 0.60. ``spt_llr`` uses 18 %, because its pins need a longer perimeter than its
cells give at 40 %. ``spt_egress``, ``spt_ingress_track``, ``spt_csr`` and ``spt_rstore`` use 25 %
and 0.45, because at 40 % the egress routed with overflow, the channel tracker and the register file
ended detailed routing with thousands of violations, and the store could not place its hold buffers.
The store has its own macro halo, clock pin and clock-tree settings, given below. ``spt_tse_list``
(43,339 cells) is laid out whole with settings of its own, given after the table. A larger unit is laid
out by its parts (``PNR_PARTS_<unit>``), each as a design of its own in ``build/pnr/<part>``, and the
unit fails if any part fails. Its own logic outside the parts is not laid out, and
``make synth-glue DESIGN=<unit>`` gives its size. A part synthesized alone keeps every port, so it is
larger than inside its unit. The array build has one ``spt_ingress_track`` for each input stream,
with the same ports and no parameters, so one layout covers both. ``spt_ingress_fe`` belongs to the
reduced build only and is not laid out. ``spt_ingress_rec``, the reduced build's record writer with
its own level-constant unit, is in both file lists and is laid out alone. A unit or part in
``PNR_OVERSIZE`` is past the size with no parameter or part list that brings it under, and
``make pnr`` fails it at once.

.. list-table:: Layout of the units and parts (``make pnr DESIGN=<unit or part>``)
   :header-rows: 1
   :widths: 18 16 13 10 8 8 8 8 6 5

   * - Unit or part
     - Cells after synthesis
     - Cells after layout
     - Area (um^2)
     - Setup WC
     - Hold BC
     - Setup BC
     - Hold WC
     - DRC
     - Unrouted
   * - ``spt_desc``
     - 14,853 with 56 macros
     - 22,825 with 56 macros
     - 8,027
     - +439.8 ps
     - +10.1 ps
     - +1166.4 ps
     - +84.0 ps
     - 0
     - 0
   * - ``spt_llr``
     - 23,384
     - 30,554
     - 3,653
     - +384.2 ps
     - +43.5 ps
     - not recorded
     - not recorded
     - 0
     - 0
   * - ``spt_ingress_jobs``
     - 11,448 with 16 macros
     - 13,421 with 16 macros
     - 3,341
     - +624.2 ps
     - +37.4 ps
     - not recorded
     - not recorded
     - 0
     - 0
   * - ``spt_sched``
     - 13,286
     - 14,123
     - 1,695
     - +408.1 ps
     - +43.4 ps
     - +874.7 ps
     - +97.4 ps
     - 0
     - 0
   * - ``spt_rstore``
     - 28,837 with 88 macros
     - 44,538 placed instances after clock-tree synthesis, stopped in global routing
     -
     - +211.4 ps after clock-tree synthesis
     - +20.0 ps after clock-tree synthesis
     -
     -
     -
     -
   * - ``spt_ingress_chan``
     - 7,090 with 16 macros
     - 10,906 with 16 macros
     - 5,612
     - +49.7 ps
     - +15.7 ps
     - +721.8 ps
     - +79.0 ps
     - 0
     - 0
   * - ``spt_tse_load``
     - 20,459
     - 20,698
     - 2,722
     - +713.5 ps
     - +37.6 ps
     - +1093.1 ps
     - +82.9 ps
     - 0
     - 0
   * - ``spt_csr``
     - 13,863
     - 15,308
     - 2,052
     - +954.0 ps
     - +36.8 ps
     - +1142.3 ps
     - +81.9 ps
     - 0
     - 0
   * - ``spt_ingress_track``
     - 18,756
     - 20,874
     - 2,702
     - +417.8 ps
     - +35.7 ps
     - +1175.7 ps
     - +78.8 ps
     - 0
     - 0
   * - ``spt_egress``
     - 31,554 with 96 macros
     - 51,288 placed instances, detailed router killed for lack of memory, see below
     -
     - +4.05 ps after global routing
     - +15.78 ps after global routing
     -
     -
     -
     -
   * - ``spt_ingress_ant_stream``
     - 19,806 with 32 macros
     - not laid out
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_ingress_ant_table``
     - 37,607
     - not laid out
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_tse_pd_terms``
     - 41,035
     - past the size
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_tse_pd_child`` with ``spt_tse_order``
     - 24,259
     - not laid out
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_tse_list``
     - 43,339 with 1 macro
     - 42,301 with 1 macro
     - 5,888
     - +103.00 ps
     - +37.87 ps
     - +1066.99 ps
     - +29.63 ps
     - 0
     - 0
   * - ``spt_qrd``
     - 497,150 with 24 macros
     - past the size
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_rot``
     - 515,916 with 32 macros
     - past the size
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_rts_seq``
     - 14,457
     - 16,625
     - 1,964
     - +420.4 ps
     - +37.2 ps
     - +880.5 ps
     - +82.5 ps
     - 0
     - 0
   * - ``spt_rts_lambda``
     - 17,789 with 52 macros
     - not laid out
     -
     -
     -
     -
     -
     -
     -
   * - ``spt_rts_row``
     - 25,767
     - 27,425
     - 3,363.5
     - +289.6 ps
     - +54.8 ps
     - +841.2 ps
     - +109.5 ps
     - 0
     - 0
   * - ``spt_rts_apri``
     - 22,748
     - 23,392
     - 2,902.5
     - +136.0 ps
     - +37.7 ps
     - +1093.4 ps
     - +76.4 ps
     - 0
     - 0

Cells after synthesis come from ``make synth DESIGN=<unit or part>``. The own logic of
``spt_ingress`` is 800 cells and that of ``spt_rts`` is 14,796 cells (``make synth-glue``). Neither is
laid out.

``spt_tse`` is laid out by five parts (``PNR_PARTS_spt_tse``): ``spt_tse_pd``, ``spt_tse_list``,
``spt_tse_load``, ``spt_tse_ctx`` and ``spt_tse_apri``. Its RTL contains only its part instances and
the wires between them. ``spt_tse_ctx`` holds the context state, the issue pick, the write-back and
the row and partial-distance RAMs. The RAMs stay with the issue pick because their read addresses
are formed from it in the same cycle. The pins of ``spt_tse_apri`` need more perimeter than a square
core at 40 % gives, so it is laid out at 22 % (``syn/config.mk``), which gives about 532 um. On the
RTL of commit 0a7fa6d, before
``spt_tse_ctx`` was split off, ``make synth-glue DESIGN=spt_tse`` gave 69,076 cells with 26
``fakeregfile_32x46`` macros.

.. list-table:: Parts of ``spt_tse`` outside the search pipeline and list (``make synth DESIGN=<part>``, own logic ``make synth-glue DESIGN=spt_tse``)
   :header-rows: 1
   :widths: 22 22 12 12 16 16

   * - Part
     - Cells after synthesis
     - Area (um^2)
     - Port bits
     - Perimeter the pins need
     - Perimeter at 40 %
   * - ``spt_tse_ctx``
     - 40,163 with 26 macros
     - 7,518
     - 5,056
     - 485.4 um
     - 548.4 um
   * - ``spt_tse_apri``
     - 29,859
     - 3,886
     - 5,222
     - 501.3 um
     - 394.2 um
   * - ``spt_tse`` own logic, before ``spt_tse_apri`` was made a part
     - 29,999
     - 3,910
     - 7,941
     - not laid out
     - not laid out

The perimeters are computed as for the parts of ``spt_rts`` below. ``spt_tse_ctx`` is 0.4 % over
40,000 cells when synthesized alone, because it keeps every port. Most of its port bits are the
context headers (1,976) and the row words in and out (2,016). Neither part has been laid out. With
``spt_tse_apri`` a part, the own logic of ``spt_tse`` is the few header-field assignments between
the parts.

``spt_ingress_ant`` is laid out by its two parts. Synthesized whole it has 55,593 cells with 32
``fakeregfile_128x64`` macros and 4,341 port bits (``make synth DESIGN=spt_ingress_ant``), past the
size at which a unit is laid out whole. Most of it is the element table. Its 4 x 32 entries are
read at four head candidates and searched by the flag clear, the waiting count and the a-priori
lookup in every cycle, so they stay in flops. ``spt_ingress_ant_table`` holds the entries with every
search and has 389 port bits, and ``spt_ingress_ant_stream`` holds the rest with the sample RAM and
has 4,538 port bits. The unit's own logic outside the two parts is their two instances (``make
synth-glue DESIGN=spt_ingress_ant``).

``spt_csr`` passes ``make pnr DESIGN=spt_csr``. ``spt_ingress_track`` passes
``make pnr DESIGN=spt_ingress_track`` on the RTL of commit 95ba67d, in 48 min with 3 cores and a
peak of 8.6 GB. Its two earlier layouts had their detailed router stopped for lack of memory while
other builds ran beside them.

``spt_egress`` takes the store's macro halo, clock pin and clock-tree settings, because its first
layout had the store's fault: a macro clock pin at 930.9 ps, a register leaf buffer behind a wire of
160.2 ps, and hold missed by 423.1 ps after clock-tree synthesis. With them the clock tree meets
setup (+25.4 ps at WC) after 4,456 hold buffers, and global routing ends with no overflow, setup
+4.05 ps at WC and hold +15.78 ps at BC after 357 more hold buffers. The detailed router was then
killed by the kernel for lack of memory at 10 % of its first pass, at 24.4 GB, while other builds
ran beside it on the 23 GB machine. This was the second layout of the egress on the current RTL,
so it is listed with these figures. The setup margin after global routing is thin, and the worst
path was not read.

``spt_ingress_chan`` passes ``make pnr DESIGN=spt_ingress_chan`` on the RTL of commit 95ba67d, in
42 min with 3 cores and a peak of 6.3 GB. ``make pnr DESIGN=spt_rts`` was started on the RTL of
commit 83d61aa, which lays out the parts one after another. ``spt_rts_seq`` passes, and the run of
``spt_rts_lambda`` was still in detailed routing after 1.5 hours at about 8.5 GB when it was
stopped. ``spt_rts_row`` passes on the RTL of commit e71c135 (1 h 25 min, 9.2 GB peak) and
``spt_rts_apri`` on the RTL of commit 5ea1bd6 (34 min, 7.5 GB). Both parts changed afterwards: the
working row now registers the a-priori layer's lambdas and valid bits beside its products, and
that RTL has not been laid out.

The first layout of ``spt_ingress_ant_stream`` (commit 5ea1bd6) stopped in clock-tree synthesis,
because 2,971 endpoints missed hold and the repair reached the resizer's buffer cap after 5,914
buffers. Its 32 macros and its input register are written straight from its pins, as in the store,
so its second layout (commit e047a78) took the store's macro halo, clock pin and hold-repair
settings. It stopped in macro placement (``MPL-0003``): with the wider halo the 32 macros take
24,497 of the 28,787 um^2 of a core at 40 %, and the store runs at 25 %. The part is listed after
these two layouts. ``spt_rot_arb`` passes ``make pnr DESIGN=spt_rot_arb`` on the same commit (954
cells, setup +883.0 ps at WC and +1109.1 ps at BC, hold +131.7 ps at WC and +59.3 ps at BC, 0 DRC, 0
unrouted, 6.5 minutes), and ``spt_qrd_arb`` passes ``make pnr DESIGN=spt_qrd_arb`` (3,342 cells,
setup +1189.4 ps at WC and +1602.4 ps at BC, hold +96.8 ps at WC and +43.5 ps at BC, 0 DRC, 0
unrouted, 17.7 minutes). Three more parts of the QR pass on commit f6aaeef, whose RTL for them is
this landing's: ``spt_qrd_sqrt`` (10,479 cells, setup +767.4 ps at WC and +1722.0 ps at BC, hold
+95.8 ps at WC and +46.7 ps at BC, 24 minutes, 4.0 GB), ``spt_qrd_seq`` (16,693 cells, +483.0 and
+1004.7 ps, hold +82.5 and +36.0 ps, 21 minutes, 5.6 GB) and ``spt_qrd_out`` (21,770 cells, +1151.2
and +1568.8 ps, hold +80.0 and +43.1 ps, 34 minutes, 8.1 GB), each with 0 DRC and 0 unrouted nets.
``spt_ingress_ant_table`` was laid out twice, and both runs were stopped by hand in detailed
routing. At 40 % utilization (commit 5ea1bd6) the repair after global routing left -28.0 ps of setup
at WC on ``apri_accepted_o``, and the first routing pass reached 80 % with 7,795 violations at 10.9
GB. At 25 % (commit 1fadd83) the same repair left -166.9 ps at the same port, and the first pass
reached 80 % with 6,524 violations at 13.2 GB. The accepted a-priori count is a population count
formed from the part's inputs within the cycle, and the stream part adds it to its element-in count
in the same cycle, so the path takes both parts' port budgets. The part is listed after these two
layouts, with -28.0 ps before detailed routing as its best figure.

``spt_tse_list`` passes ``make pnr DESIGN=spt_tse_list`` on the RTL of commit 65e70b0, in 1 h 49 min
with 3 cores. Detailed routing takes 1 h 20 min of that, ends its first pass with 11,551 violations
and its seventh with none, and peaks at 13.3 GB. Its worst setup path at WC runs from
``quarter_metric_r2`` through the last comparison of the worst-leaf search and the radius selection
to ``radius_o``, which leaves the unit without a register. The first layout stopped in global
routing with one overflow on M5. The macro placer had put the path RAM 2 um from the left edge,
and the pin placer put most of the 949 pins on the left and bottom edges at 0.096 um spacing, so
the vertical channel between the macro and the die edge beside the pins was full. That layout also
had its clock pin at a corner and, after clock-tree synthesis, 365 ps of clock latency at the launch
flop of the radius path and 7.9 ps of setup slack at ``radius_o``. ``syn/pnr_list_macro.tcl`` now
moves the macro to the middle of the core after macro placement, ``syn/pnr_clock_pin.tcl`` places
the clock pin at the middle of the top edge, and setup repair aims 50 ps past zero
(``SETUP_SLACK_MARGIN``). The latency at that flop is then 260 ps, the hold repair after clock-tree
synthesis inserts 70 buffers instead of 341, and global routing ends without overflow.

Clock tree of the store
-----------------------

``spt_rstore`` holds 88 register-file macros (72 ``fakeregfile_32x46`` and 16
``fakeregfile_128x64``). Each is small and has its ``rclk`` and ``wclk`` pins next to each other on
one vertical edge, and each of those pins loads the clock with 25 fF, against 0.5 fF for the clock
pin of a flop. Clock-tree synthesis takes all 176 macro clock pins as sinks and builds them a tree
of their own beside the register tree. The vector write port is registered (``vec_push_data_q``) and
the slot write data go to their macros straight from the input pins.

Earlier layouts of the store stopped in clock-tree synthesis, with the write-data pins of the macros
missing hold by up to 491.8 ps at BC and a hold repair of 11,549 buffers, of which detailed
placement could not place 158. The flow's ``cts`` target was run with the variables of ``make pnr
DESIGN=spt_rstore`` and ``SKIP_CTS_REPAIR_TIMING=1``, and OpenSTA was run on its result with
placement parasitics. The table gives the hold endpoints below zero at BC, before the change below
and after it, both without the repair.

.. list-table:: Hold endpoints of the store below zero at BC after clock-tree synthesis
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Path
     - Endpoints before
     - Worst before
     - Endpoints after
     - Worst after
   * - flop to macro write pin
     - 1,665
     - -491.8 ps
     - 768
     - -186.5 ps
   * - input pin to macro write pin
     - 1,184
     - -432.7 ps
     - 707
     - -179.8 ps
   * - input pin to flop
     - 682
     - -212.3 ps
     - 511
     - -108.1 ps
   * - ``rst_n`` to flop (removal)
     - 123
     - -159.7 ps
     - 50
     - -74.3 ps

Before the change, the worst path ran from ``vec_push_data_q[322]`` to ``wdata_in[0]`` of the vector
macro in row 0 and column 7.

.. list-table:: Worst hold path of the store at BC before the change
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Time
   * - clock arrival at the launching flop
     - 393.7 ps
   * - clock to output of the flop (``DFFHQx4``) and wire to the macro
     - 76.2 ps
   * - data arrival at ``wdata_in[0]``
     - 469.9 ps
   * - clock arrival at ``wclk``, slew 830.7 ps
     - 915.2 ps
   * - of which the wire from the macro's leaf buffer
     - 349.4 ps
   * - clock reconvergence pessimism
     - -3.5 ps
   * - hold time of ``wdata_in`` in the ``fakeregfile_32x46`` model
     - 50.0 ps
   * - slack
     - -491.8 ps

The hold constraint of ``wdata_in`` in the liberty model is a 2 x 2 table over clock and data slews
of 9 ps and 227 ps, with every entry 50 ps, so it gives 50 ps at any slew and is not the cause. The
macro clock pins are sinks of the tree, so they are not missed either. The cause is the macro
placement. The macros were packed into arrays along the die edges, 4 um apart, and the platform
cuts the cell rows 2 um around each macro, so no row was left between them. Detailed placement
moved the leaf buffers that clock-tree synthesis had put at the macro clock pins out of the arrays,
by up to 144.6 um, and each of those wires then carried 50 fF of pin load. The register tree has no
such wires, so the macro clock arrived about 520 ps after the clock of the flops that write the
macros. The clock pin was also placed at a corner of the die, 243 um from the root of the tree.

The store now uses a horizontal macro halo of 6 um (``MACRO_PLACE_HALO = 6 2``) and starts its rows
1 um from each macro (``MACRO_ROWS_HALO_X = 1``), which leaves rows about 10 um wide beside the
clock pins. Each macro gets a leaf buffer of its own (``CTS_ARGS`` with ``-macro_clustering_size 2``
and ``-macro_clustering_max_diameter 5``), and ``syn/pnr_clock_pin.tcl`` places the clock pin at the
middle of the top edge. After clock-tree synthesis the largest move of detailed placement is 3.0 um,
and the flop that launches the worst path gets its clock at 317.6 ps at BC, against 393.7 ps before.

The hold misses are not gone. The macro tree ends in buffers that each drive up to 14 leaf buffers
along the die edges, so the macro of the worst path still gets its clock at 523.4 ps, and the
register tree is longer than the minimum input delay of 260.4 ps. The hold repair of the flow's
``cts`` target inserts 7,463 buffers for 2,725 endpoints, with detailed placement moving no cell by
more than 7.2 um, and the store then meets hold at BC with +20.0 ps and setup at WC with +211.4 ps.
This is still just over the resizer's default cap of 20 % of the 37,075 instances, so
``syn/pnr_hold_buffers.tcl`` stays. A run with a buffer every 25 um in the tree
(``-distance_between_buffers 25``) brought the flop-to-macro misses down to 124 at -68.5 ps, but
made the register tree 14 buffers deep and its latency 451 ps, which raised the misses from the
input pins, so it was not kept. The layout with the change was stopped in global routing, which was
removing overflow, to leave memory to another layout, so the store has no routed result yet.

Repeated-tree search by parts
-----------------------------

``spt_rts`` synthesized whole to 87,344 cells with 52 macros and 9,766 port bits (``make pnr
DESIGN=spt_rts`` on a copy with the unit taken off ``PNR_OVERSIZE``, RTL of commit a06b428). That
layout stopped at pin placement, because 9,766 pins need a die perimeter of 937.5 um and 40 %
utilization gave 794.2 um. Most of its ports are per-context arrays (the a-priori blocks of 4,096
bits, the lambda row of 2,368 bits and the ML labels of 512), so the unit is laid out by the four
parts listed under spt_engine in the Spinetail-MIMO microarchitecture (``PNR_PARTS_spt_rts``), and
its parts are limited by their pins more than by their cells.

The lambda RAM part takes the working row in and gives the read row out, so it has the most pins.
The sequencer is a part of its own, which leaves in the own logic only the second context register
and the selections by context that feed the parts. The flagged class-2 test takes one layer of the
working row from ``spt_rts_row``, so ``spt_rts_apri`` has 1,105 port bits, where the whole row and
its valid positions as inputs would give it 3,230.

.. list-table:: Parts of ``spt_rts`` (``make synth DESIGN=<part>``, own logic ``make synth-glue DESIGN=spt_rts``)
   :header-rows: 1
   :widths: 22 22 12 12 16 16

   * - Part
     - Cells after synthesis
     - Area (um^2)
     - Port bits
     - Perimeter the pins need
     - Perimeter at 40 %
   * - ``spt_rts_seq``
     - 14,457
     - 1,800
     - 1,490
     - 143.0 um
     - 268.3 um
   * - ``spt_rts_lambda``
     - 17,789 with 52 macros
     - 6,261
     - 4,864
     - 466.9 um
     - 500.4 um
   * - ``spt_rts_row``
     - 25,767
     - 3,145
     - 3,069
     - 294.6 um
     - 354.7 um
   * - ``spt_rts_apri``
     - 22,748
     - 2,815
     - 1,105
     - 106.1 um
     - 335.5 um
   * - ``spt_rts`` own logic
     - 14,796
     - 1,237
     - 9,766
     - not laid out
     - not laid out

The perimeter the pins need is 0.096 um a pin, the figure of the whole unit's pin placement above.
The perimeter at 40 % is that of a square core holding the synthesis area at 40 % utilization, with
the macros at their liberty area, which is smaller than their LEF area. Every part has room for its
pins at the common settings, so none has settings of its own. The parts have not been laid out.

Partial-distance pipeline by parts
----------------------------------

``spt_tse_pd`` synthesized whole to 61,346 cells with ``spt_tse_order`` before its stage 1 lost its
multipliers, and it is now laid out by two parts (``PNR_PARTS_spt_tse_pd``), cut after the stage-4
flops as described under spt_engine in the Spinetail-MIMO microarchitecture. A part is timed with
the port delays of ``syn/constraint.sdc``, so a pipeline stage whose logic starts at an input port or
ends at an output port must fit in half of the period. The cut was chosen with the earlier delays of
a quarter of the period, under which such a stage had three quarters. Stages 2 and 3 did not fit,
and stage 4 did. Stage 1 starts at the row inputs,
so it ends at the registered carry-save rows and leaves the adds of the row sums to stage 2.

Two earlier cuts were synthesized. With the cut after the stage-2 logic, the part holding stages 3
to 5 had 42,041 cells. With the cut after the stage-3 logic, the first part had 38,193 cells, but
its stage-3 outputs missed setup at WC by 122.5 ps (``make sta DESIGN=spt_tse_pd_terms``).

On commit 792e4a8 stage 1 still ended in a plain add, and ``spt_tse_pd_terms`` had 41,035 cells and
missed setup at WC by 44.3 ps from the row inputs (``row_odd_i``) into ``low_sum_s2``. A version
with a Kogge-Stone add in stage 1 had 39,522 cells and missed by 92.8 ps on the same path. The final
mapping of the flow (abc) restructures the logic and is not given the input delays, so the form of
the add in the RTL did not shorten that path. The adds were therefore moved to stage 2, and the energy terms took the sparse form of the adder. The part is now
under the size and meets setup at its ports, so it is no longer in ``PNR_OVERSIZE``.
``make pnr DESIGN=spt_tse_pd`` has not been run since.

.. list-table:: Parts of ``spt_tse_pd`` (``make synth DESIGN=<part>`` and ``make sta DESIGN=<part>``, ``spt_tse_pd_terms`` on commit 3323385, ``spt_tse_pd_child`` on commit e348ff3, whose logic of the part is the same)
   :header-rows: 1
   :widths: 24 14 10 10 14 14 14

   * - Part
     - Cells after synthesis
     - Area (um^2)
     - Port bits
     - Perimeter the pins need
     - Perimeter at 40 %
     - Setup WC with the port delays
   * - ``spt_tse_pd_terms``
     - 38,698
     - 4,807
     - 2,315
     - 222.2 um
     - 438.5 um
     - +505.7 ps
   * - ``spt_tse_pd_child``
     - 24,259
     - 2,684
     - 1,028
     - 98.7 um
     - 327.7 um
     - +520.3 ps

Neither part has macros. The perimeters are found as for the parts of ``spt_rts``. Hold at both
corners is met in each part, with +80.3 ps at WC and +38.5 ps at BC, and setup at BC with +1527.4 ps
and +1268.7 ps. The worst setup path of ``spt_tse_pd_terms`` at WC runs from the layer constants of
stage 3 (``lc_s3``) through the energy adds into ``energy_term_o``. The paths from the row inputs
into the registered rows of stage 1 (``tree_sum_s2`` and ``tree_carry_s2``) have more than +612 ps,
because none of them is among the 20 worst endpoints. With the sparse adder also on the two partial
sums (commit e0b9edb), the part had 38,957 cells and +584.0 ps, but the engine had +255.3 ps, as
given under the engine's timing. The worst setup path of ``spt_tse_pd_child`` runs from the stage-4
inputs into the selected increment (``increment_s5``). Neither part has been laid out.

With the same seeds, ``make unit UNIT=spt_engine SEEDS="1 2 3 4"`` printed the same output on
commits e0b9edb and 3323385 as on commit 83ac3af, before the change. The array harness built from commit e0b9edb
passed ``top_bringup`` and ``top_apri_random``. ``top_qam_mixed`` and ``top_accuracy_256qam`` failed
at cycle 1 on the assertion ``a_rot_flush_copy`` of the CSR checker, outside the partial-distance
pipeline, with no LLR mismatch against the model, and the accuracy compare of the
``top_accuracy_256qam`` dump passed when run by hand. These two tests were not run on commit 83ac3af,
so it is not shown that they fail there too. The harness, ``make lint`` and the mutants were not run
again on commit 3323385.

Front end by parts
------------------

``spt_qrd`` and ``spt_rot`` are about 530,000 cells each, so ``make pnr`` lays them out by their
parts (``PNR_PARTS_spt_qrd`` and ``PNR_PARTS_spt_rot``). Every module that the two units instantiate
is a part, except the RAM wrappers of ``spt_qrd``, which stay in the unit's own logic with their
macros. The Q buffer RAM of ``spt_rot`` is the part ``spt_rot_qbuf`` with its write register. Nearly all of
``spt_rot`` is ``spt_rot_mac``, whose 64 lanes form the 256 products a cycle that the rotation rate
needs at 64 ports, and most of ``spt_qrd`` is ``spt_qrd_lanes`` and ``spt_qrd_pivot``. These three
parts take their lane count from a module parameter (``LaneCount``) whose default is the package
value, 64 lanes in the rotation and 16 in the QR unit, and the units instantiate them at the default.
The ports, the sum trees and the widths of the partial sums follow the count. The rotation MAC takes
2 to 64 lanes. The pivot unit keeps 5 x ``LaneCount`` rows of q and gives the first 64 of them, or
all of them at fewer than 13 lanes, at its column output.

``syn/config.mk`` gives each of the three a reduced lane count in ``PNR_PARAMS_<part>`` and passes
it to synthesis as the flow's ``VERILOG_TOP_PARAMS``, so ``make synth DESIGN=<part>`` and
``make pnr DESIGN=<part>`` both run at that count, and ``PNR_PARAMS_<part>=`` on the command line
gives the full size. The flow does not rebuild a netlist when only the count changes, so the part's
results must be removed before it is run at another count. The reduced count is the largest that
synthesizes under 40,000 cells. Each pipeline stage is kept at any count, but a sum stage with fewer
than its full number of inputs is shorter, so a reduced layout does not give the timing of those
stages at the full size. The unit testbenches ``unit_spt_rot_mac``, ``unit_spt_qrd_lanes`` and
``unit_spt_qrd_pivot`` run each of the three at its reduced count and at the package count, and read
the reduced count from ``syn/config.mk``.

.. list-table:: Parts of ``spt_qrd`` and ``spt_rot`` (``make synth DESIGN=<part>``, own logic ``make synth-glue DESIGN=<unit>``)
   :header-rows: 1
   :widths: 22 8 20 10 10 15 15

   * - Part
     - Lanes
     - Cells after synthesis
     - Area (um^2)
     - Port bits
     - Perimeter the pins need
     - Perimeter at 40 %
   * - ``spt_qrd_arb``
     -
     - 3,036
     - 385
     - 88
     - 8.4 um
     - 124.2 um
   * - ``spt_qrd_load``
     -
     - 38,699
     - 4,916
     - 2,076
     - 199.3 um
     - 443.5 um
   * - ``spt_qrd_seq``
     -
     - 16,577
     - 2,021
     - 860
     - 82.6 um
     - 284.3 um
   * - ``spt_qrd_lanes``
     - 2
     - 30,660
     - 3,707
     - 478
     - 45.9 um
     - 385.1 um
   * - ``spt_qrd_pivot``
     - 3
     - 38,514
     - 4,823
     - 815
     - 78.2 um
     - 439.2 um
   * - ``spt_qrd_sqrt``
     -
     - 11,182
     - 1,299
     - 110
     - 10.6 um
     - 228.0 um
   * - ``spt_lvlconst``
     -
     - 31,782
     - 4,337
     - 267
     - 25.6 um
     - 416.5 um
   * - ``spt_qrd_out``
     -
     - 22,417
     - 3,260
     - 683
     - 65.6 um
     - 361.1 um
   * - ``spt_qrd`` own logic
     -
     - 6,692 with 24 macros
     - 6,145
     - 3,298
     - not laid out
     - not laid out
   * - ``spt_rot_arb``
     -
     - 842
     - 104
     - 49
     - 4.7 um
     - 64.4 um
   * - ``spt_rot_mac``
     - 4
     - 33,812
     - 4,056
     - 310
     - 29.8 um
     - 402.8 um
   * - ``spt_rot`` own logic
     -
     - 37,509 with 32 macros
     - 14,224
     - 4,502
     - not laid out
     - not laid out

The perimeters are figured as for the repeated-tree search above. Every part is under 40,000 cells
and has room for its pins at the common settings, so none has settings of its own. The own logic of
``spt_qrd`` is the compute-stage registers and the two working-matrix RAMs. That of ``spt_rot`` is
larger than any of its parts, because it holds the Q buffer RAM (32 macros), the two y buffers of 64
samples and the per-tenant buffer state. Neither is laid out, and no part has been laid out. The
rows below, at one lane more, show the bound of each reduced count.

.. list-table:: Parts at one lane more than their reduced count (``make synth DESIGN=<part> PNR_PARAMS_<part>="LaneCount <n>"``)
   :header-rows: 1

   * - Part
     - Lanes
     - Cells after synthesis
     - Port bits
   * - ``spt_rot_mac``
     - 5
     - 42,113
     - 374
   * - ``spt_qrd_lanes``
     - 3
     - 44,757
     - 654
   * - ``spt_qrd_pivot``
     - 4
     - 51,012
     - 1,055

Units past the size
-------------------

``PNR_OVERSIZE`` is empty: every unit past the size is laid out by parts, and every part
synthesizes under it or, in the case of ``spt_tse_ctx`` (40,163 cells), within 0.4 % of it. Any new
part must be synthesized with ``make synth`` before it is laid out.

Netlist simulation
------------------

The full-size reduced build is too large to simulate, so ``make netsim-synth`` synthesizes
``spt_top_reduced`` at ``NETSIM_ENGINES`` engines around the engine netlist, and ``make netsim``
checks that netlist in Icarus with the platform's RVT cell models (``*RVT*.v`` and ``empty.v``) and
the behavioural ``fakeregfile`` models of ``dv/netlist``. ``make netsim-macros`` first compares the
ports of those models with the platform's LEF and liberty views. ``make netsim`` runs the reset check
and then the replay, and fails if either does not print PASS. It must be run again after
``make netsim-synth`` whenever the reduced build's RTL changes.

The reset check (``dv/netlist/tb_netlist_reset.sv``) starts every flop at X, holds ``rst_n`` low for
16 cycles, and fails on an X or Z on a ready, valid, ``irq`` or tenant-ready output, or on one that
is not low in reset. Response and stream fields are payload and are checked only while their valid
is high. After 256 checked cycles the bench reads the ID register and compares it with the
specification's value. The bench sees only the outputs, so a flop without reset that loads a known
value at the first clock edge in reset is not caught.

The replay runs one top-level test (``NETSIM_TEST``, one tenant, 4 layers, 16-QAM, two jobs of 32
elements, L = 4 and K = 4) on the RTL harness built with ``EngineCount`` set to ``NETSIM_ENGINES``
(``make netsim-record``). That run must pass against the model. With ``--record=PREFIX`` the harness
also writes every port of ``spt_top_reduced`` in each cycle to ``PREFIX.cycles``, sampled after the
inputs have settled and before the rising edge, and every LLR beat that the model predicts to
``PREFIX.beats``. ``dv/netlist/tb_netlist_replay.sv`` drives the recorded inputs into the netlist one
cycle at a time and checks the following:

- every valid, ready, ``irq`` and tenant-ready output in every cycle against the RTL
- response and stream payload against the RTL while its valid is high
- every LLR beat handed over by the netlist against the model's next beat for its tenant, in TUSER,
  TKEEP, TLAST and the kept bytes of TDATA

An unknown bit from the netlist counts as a mismatch. The first cycle of a reset is not compared,
because the RTL starts from random values. The bench fails on any mismatch, a file that cannot be
opened, an unparsed line, a model beat that the netlist never sends, or a run without cycles or
beats, and it stops after 20 mismatches.

In the replay, as in the reset check, every flop and every macro word starts at X. The engine's row
loader writes the R entries at and past an element's layer count as zero, and the phase register of
``spt_tse`` has a reset, because the gate models cannot resolve a product of an unwritten entry with a
zero symbol, or the merge of the empty stage-5 operation into the phase logic, from X. Neither change
alters a result. ``NETSIM_START=zero`` starts the replay's flops and macro words at 0 instead
(``dv/netlist/zero_init.py`` writes copies of the cell models whose sequential primitives start at 0,
and the macro models clear their words when ``SPT_NETSIM_ZERO_INIT`` is defined), which tells X
pessimism of the cell models from a real dependence on an unwritten value.

``make netsim-harness`` builds the same test against the netlist in Verilator. It is not part of
``make netsim``, and it has not been run to completion.

The recording holds the a-priori stream (``s_axis_apri_*``) with the other inputs, and the replay
drives it and compares ``s_axis_apri_tready`` and ``apri_tenant_ready``. The reset check holds
``s_axis_apri_tvalid`` low with the a-priori payload at X. With these inputs left unconnected, so
that ``s_axis_apri_tvalid`` and TUSER float at Z, the replay saw ``fe_tenant_ready`` and ``irq`` at X
from cycle 119. Driving them was the only change to the bench before the replay passed.

The table gives the runs on the RTL of commit 14998cb, which has the windowed job tracker of the
ingress, a reset copy in every unit and the center scale with its exponent. The engine netlist
(306,565 cells) was synthesized with ``make synth DESIGN=spt_engine``, and the top at one engine
around it with ``make netsim-synth SYN_KEEP_UNITS=1`` (261,716 cells, 16.8 minutes, 1.2 GB).
``make netsim`` ran for 21.5 minutes with the default test and for 21.8 minutes with the flagged
test, two runs at a time, and its replay took 16.2 minutes of that in Icarus at 2.2 GB. The peak of
6.2 GB is that of the Icarus compiler.

.. list-table:: Netlist simulation of ``spt_top_reduced`` at one engine (RTL of commit 14998cb)
   :header-rows: 1
   :widths: 34 22 44

   * - ``NETSIM_TEST``
     - Target
     - Result
   * - each of the four below
     - ``make netsim`` (``netsim-reset``)
     - every control output known in all 275 cycles checked after reset, ID read as specified
   * - default (one tenant, two unflagged jobs)
     - ``make netsim`` (``netsim-replay``)
     - every output as in the RTL in 2,664 cycles, 64 of 64 beats as in the model
   * - ``--test=random --apri=uniform`` with the other options of the default, seed ``netsim_apri``
     - ``make netsim`` (``netsim-replay``)
     - every output as in the RTL in 2,665 cycles, 64 of 64 beats as in the model
   * - ``--test=short_jobs_close --snr-db=20 --apri=gaussian``, seed
       ``top_reduced_short_jobs_close_apri``
     - ``make netsim`` (``netsim-replay``)
     - every output as in the RTL in 789 cycles, 10 of 10 beats as in the model
   * - ``--test=tag_wrap_malformed --snr-db=20``, seed ``top_reduced_tag_wrap_malformed``
     - ``make netsim`` (``netsim-replay``)
     - every output as in the RTL in 10,314 cycles, 4 of 4 beats as in the model

``NETSIM_TEST`` is passed unchanged to the RTL harness, and the recording holds only the ports, so
any test of the reduced harness can be replayed. The short-job test sends six flagged jobs of 1 to 3
elements, each first beat in the cycle after the close of the job before it on the front-end and the
a-priori streams, and the RTL run counted five such closes on each. The tag-wrap test sends a job of
one element with tag 0, 255 jobs of no elements, and a job of three elements that takes tag 0 again.
Its replay took 36.8 minutes and its ``make netsim`` 42.5 minutes. Longer tests are out of reach in
Icarus, and a replay of ``top_reduced_apri_mixed`` (40,501 cycles) did not finish within 75 minutes.
Neither the array build nor the reduced build at more than one engine is simulated as a netlist.
