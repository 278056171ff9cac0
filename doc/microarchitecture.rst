Spinetail-MIMO microarchitecture
================================

The block is a chain of decoupled units. Each unit takes work for a tenant only when the next
per-tenant resource that the work needs is already reserved, so a shared unit never waits on one
tenant's downstream space. Shared types, widths and helper functions live in ``rtl/spt_pkg.sv``.
Signal names are ``source_destination_meaning``. Unit abbreviations are csr, desc, ing, qrd, rot,
sto (``spt_rstore``), sch, eng and egr. The tenant and context round-robin picks of desc, qrd, rot, sch,
eng and the egr output stage are instances of ``spt_rr_pick``, which takes the first requester after
the last pick in ascending order, wrapping around.

.. code-block:: text

   s_axis_ant  --+                                          +--> m_axis_llr
   s_axis_chan --+--> ing --> qrd --> rot --+               |
   s_axis_fe   --+    (reduced: ing straight to sto)        +--> sto --> load bus --> 16 x eng --> egr
   s_axil --> csr <--> desc <---- job reads, closes, sent ---------------------------------------+
                                        sch (DRR, reorder entry, engine choice) <-- node reports --+

Common signals
--------------

Every unit has ``clk``, ``rst_n`` (its own registered copy of the synchronized block reset, as
given in the Spinetail-MIMO implementation under Reset tree) and ``cfg_i`` (``spt_cfg_t`` from the
csr). ``cfg_i.tenant_flush[t]`` is high while tenant t is in reset. Each unit drives
``<unit>_csr_flush_done_o[t]``, a flop that is high only in a cycle after it has seen
``tenant_flush[t]`` high and while it holds no work, data, credit or pending event of tenant t. The
csr ends the reset in the first cycle in which flush has been high for at least two cycles and every
done bit of the tenant is high. After the reset ends every per-tenant pointer, count and credit of the
tenant is back at its reset value in every unit.

Handshakes are valid/ready unless stated otherwise. A pulse is a one-cycle event with no back
pressure, and the receiver must take it.

spt_csr
-------

AXI4-Lite slave, the registers of the interface specification, counters, fault log and interrupts.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``s_axil_*``
     - in/out
     -
     - control port
   * - ``build_reduced_i``
     - in
     - 1
     - value of BUILD[0]
   * - ``csr_cfg_o``
     - out
     - spt_cfg_t
     - configuration to every unit
   * - ``csr_desc_submit_valid_o``, ``_tenant_o``, ``_desc_o``
     - out
     - 1, 2, spt_desc_t
     - submit request, held until done
   * - ``desc_csr_submit_done_i``, ``desc_csr_submit_ok_i``
     - in
     - pulse, 1
     - submit answered; ok low means refused (SLVERR, REFUSED counted)
   * - ``desc_csr_next_tag_i``, ``desc_csr_queue_count_i``
     - in
     - 4 x 8, 4 x 7
     - NEXT_TAG and QUEUE
   * - ``desc_csr_done_valid_i``, ``_tenant_i``, ``_tag_i``, ``_fault_i``
     - in
     - pulse
     - job completed
   * - ``desc_csr_fault_valid_i``, ``_tenant_i``, ``_tag_i``, ``_code_i``
     - in
     - pulse
     - job faulted
   * - ``ing_csr_elem_in_i``
     - in
     - 4 x spt_elems_t
     - elements accepted this cycle (0 to 32)
   * - ``ing_csr_drop_i``
     - in
     - 4 x 2
     - dropped beats this cycle
   * - ``sch_csr_nodes_i``
     - in
     - 4 x 5
     - node expansions this cycle
   * - ``sch_csr_ctx_held_i``
     - in
     - 4 x 8
     - contexts each tenant holds (CTX_HELD)
   * - ``egr_csr_elem_out_i``, ``egr_csr_exhausted_i``
     - in
     - 4, 4
     - pulse per element sent, and per element sent with the exhausted flag
   * - ``flush_done_i``
     - in
     - 4
     - AND of every unit's done bits (formed at the top)
   * - ``irq_o``
     - out
     - 4
     - interrupts

spt_desc
--------

Four 64-entry queues in one RAM (``spt_job_t`` per entry, slot = tag mod 64), validation, the per-job
constants, the job read port, job closes and in-order completion. The reciprocal and square root of
the per-job constants are computed by an iterative unit while the submit is pending, so the submit is
answered only after the entry is written.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - submit, next tag, queue count, done and fault events
     - 
     -
     - the csr's counterparts above
   * - ``desc_ing_next_tag_o``
     - out
     - 4 x 8
     - tag the next submit gets; the jobs from an ingest pointer up to it are queued
   * - ``desc_ing_malformed_o``
     - out
     - 4 x 64
     - bit (t, slot) set while the job in that slot is queued and malformed
   * - ``<c>_desc_rd_req_i``, ``_tenant_i``, ``_tag_i``
     - in
     - 1, 2, 8
     - job read request of client c (ing, qrd), held until granted
   * - ``desc_<c>_rd_gnt_o``
     - out
     - 1
     - request taken this cycle
   * - ``desc_<c>_rd_valid_o``, ``desc_<c>_rd_job_o``
     - out
     - 1, spt_job_t
     - read data, exactly two cycles after the grant
   * - ``ing_desc_close_valid_i``, ``ing_desc_close_i``
     - in
     - pulse, spt_close_t
     - job closed on both streams, in tag order per tenant
   * - ``egr_desc_sent_valid_i``, ``_tenant_i``, ``_tag_i``
     - in
     - pulse
     - one element of the tenant's oldest open job left the output

The read port grants one request a cycle, round-robin between clients. A malformed job is reported
closed internally at submit with zero accepted elements.

A submit takes four steps: capture (``SubIdle``), check (``SubCheck``), the reciprocal
(``SubCompute``) and the entry write (``SubWrite``). The capture also registers a one-hot copy of the
tenant, and the check registers the tenant's next tag (``sub_tag_q``) and a one-hot copy of its slot
(``sub_slot_onehot_q``). The write addresses both RAMs and updates the tag counter and the close and
malformed bits from these registers, so the macro address pins and the queue state are driven from
flops. The tag cannot change between the check and the write, because only the write advances it.
The write waits for a cycle without a close from the ingress, because both write the close RAM.
It also sets the job's bit in ``desc_ing_apri_o`` when the APRI field is set, and the completion of
the job or a tenant reset clears it, as they clear the malformed bit.

spt_ingress
-----------

Per-tenant antenna buffers (32 elements) and channel buffers (two matrices), or the front-end record
parser in the reduced build (parameter ``Reduced``), and in both builds the a-priori unit buffers
(32 units). It keeps an ingest pointer and beat count per stream per tenant, drives the tenant-ready
bits, classifies and drops beats, closes jobs, and hands accepted elements on in order. The
a-priori signals are listed under A-priori path.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``s_axis_ant_*``, ``ant_tenant_ready_o``, ``s_axis_chan_*``, ``chan_tenant_ready_o``
     - in/out
     -
     - array-build streams (tied off in the reduced build)
   * - ``s_axis_fe_*``, ``fe_tenant_ready_o``
     - in/out
     -
     - reduced-build stream (tied off in the array build)
   * - desc read port, ``desc_ing_next_tag_i``, ``desc_ing_malformed_i``
     - in/out
     -
     - job parameters
   * - ``ing_desc_close_valid_o``, ``ing_desc_close_o``
     - out
     - pulse, spt_close_t
     - job closes
   * - ``ing_csr_elem_in_o``, ``ing_csr_drop_o``
     - out
     - 4 x spt_elems_t, 4 x 2
     - counter events
   * - ``ing_qrd_matrix_valid_o``, ``ing_qrd_matrix_id_o``
     - out
     - 4, 4 x spt_matrix_id_t
     - tenant's oldest channel matrix is complete in its buffer
   * - ``qrd_ing_chan_rd_en_i``, ``_tenant_i``, ``_addr_i``
     - in
     - 1, 2, 6
     - read beat (column * 8 + row beat) of the tenant's oldest matrix
   * - ``ing_qrd_chan_rd_data_o``
     - out
     - 256
     - read data one cycle after the read
   * - ``qrd_ing_matrix_pop_i``
     - in
     - 4
     - pulse, oldest matrix consumed
   * - ``ing_rot_elem_valid_o``, ``ing_rot_elem_o``
     - out
     - 4, 4 x spt_ing_elem_t
     - tenant's oldest accepted element
   * - ``rot_ing_ant_rd_en_i``, ``_tenant_i``, ``_beat_i``
     - in
     - 1, 2, 2
     - read one antenna beat of that element
   * - ``ing_rot_ant_rd_data_o``
     - out
     - 512
     - read data one cycle after the read
   * - ``rot_ing_elem_pop_i``
     - in
     - 4
     - pulse, oldest element consumed
   * - ``ing_rot_done_tag_o``
     - out
     - 4 x 8
     - every job with an older tag has handed its last element to the rotation
   * - ``ing_ant_discard_o``
     - out
     - 4
     - pulse, oldest element discarded (no matrix will cover it); left open in the core for the
       testbench
   * - ``ing_fe_record_done_o``
     - out
     - 4
     - pulse, a group record committed or cancelled (reduced build); left open in the core for the
       testbench
   * - slot and vector write ports
     - out
     -
     - reduced build only, same signals as the qrd and rot drive into the store

In the array build the antenna, channel and a-priori streams each pass through an input stage,
``spt_ingress_input``, one module for all three with the data width as a parameter. It registers the
beat (TVALID with reset, TDATA, TUSER and TLAST), so a beat is classified, written to its buffer and
applied to the per-tenant state in the cycle after it arrives, and the tenant bits of TUSER, which
select among every per-tenant table, start from flops. The register also holds the tenant's enable
and reset and its tenant-ready bit, all sampled in the arrival cycle, and the drop and overrun rules
are judged on these. The stage then checks the registered tag against the tenant's ingest and next
job, selects the job the beat belongs to and forms the close record of a cut, and for the antenna
and channel streams it decodes the arriving beat for the term of the tenant-ready bit below. A beat
whose tenant enters reset while it is in the register is discarded with the tenant's data and is not
counted in DROPPED, APRI_IN or APRI_DROPPED, because it arrived before the reset. TREADY stays high
out of reset, and the reduced build's front-end and a-priori streams have no input register.

The tag check is one function of ``spt_ingress_pkg`` (``judge_beat``), called on the registered beat
by the input stage and on the arriving beat by the front-end and a-priori streams of the reduced
build. A beat that it hands on is then judged against its unit by a second function
(``unit_close``), which the antenna, channel and a-priori streams share. A first beat of a unit
without room is dropped and closes the job as an overrun. The beat that completes the job's last
unit closes it, and TLAST on any other beat closes it early. Each stream keeps its own unit sizes,
counts and state. The front-end stream has rules of its own for the record and row phases and does
not use the second function.

Every stream counts a beat in the cycle after its arrival. The reduced build judges its beats in
the arrival cycle and registers the counter events on their way to ``spt_csr``. The array build
judges them from the input registers one cycle later, so its drops and a-priori takes go to
``spt_csr`` without that register. Registered once more, a dropped beat of the cycle before the last
cycle of a tenant reset would be counted after the clear. The path therefore runs from the input
register through the tag check into the counters of ``spt_csr`` in one cycle.

The antenna buffer's write port is registered as well, so the beat count of the classification does
not drive the address pins of the 32 RAM macros. A beat is therefore written two cycles after it
arrives. The rotation can read an element at the earliest two cycles after its last beat is
classified, which is one cycle after that beat is written.

The tenant-ready bit must count a unit whose first beat arrived in the previous cycle, although that
beat reaches the per-tenant state only now. The bit is therefore computed from the occupancy and the
partial unit left by the registered beat, and it is also lowered when the arriving beat (TVALID
high, TLAST low) belongs to the tenant, its bit is high, no unit of the tenant is in progress, and
one more unit would fill the buffer. Only TVALID, TLAST and the tenant bits of the arriving beat
enter this term, to keep the input path short. The two cycles in which the bit is therefore low with
room, and the release events that return room, are given in the interface specification (Input
streams). The antenna and channel streams keep the bit in ``spt_ingress_room``, one instance per
tenant, with the occupancy width and the buffer depth (32 elements or two matrices) as parameters.
The rotation's pop and an element discarded at the head both retire the head element, so both
return room, and the discard is brought out on ``ing_ant_discard_o`` because no other port shows
it.

An element is handed to the rotation only when it is accepted (its group's matrix is complete in the
buffer or already taken by the QR). ``last_of_group`` is set on element G-1 of a group and on element
N-1 of the job. Elements of a group whose matrix will never arrive are discarded when the channel
stream closes.

ELEMS_IN counts an element in the cycle in which it becomes accepted, not when it is handed on, and
the count reaches the register one cycle later through ``ing_csr_elem_in_o``. In the array build the
acceptance itself comes one cycle after the beat, because of the input register. An antenna beat
that completes an element counts it if the channel stream already covers its index. The coverage is
the live count of the channel's ingest job or, when the channel stream has closed that job, an entry
of a table of eight channel counts per tenant. An entry is written at each channel close with a
nonzero count whose job the antenna stream has not closed, and it is cleared once the antenna ingest
position passes it. At most seven entries of a tenant are in use. A job after the antenna ingest job
has sent no element yet, so while it holds an entry its first matrix is still in the channel buffer
(two matrices) or in a Q buffer (four, reserved when the QR picks the matrix), which bounds those
jobs to six. The antenna ingest job itself adds one, because its channel stream can close short and
its last matrix can be used up before the antenna stream closes it. The checker of the antenna
ingress asserts the bound and prints the peak occupancy over all tenants at the end of a simulation.

An element that is not yet covered keeps a flag in the antenna buffer. When a channel matrix
completes, the elements it accepts are the flagged ones of its job, in index order, up to the number
of elements the matrix covers, including one completed by an antenna beat in the same cycle. The flags
of those elements are cleared in the next cycle, which is always before the tenant's next matrix.
A flagged element of a job that the channel stream closes without covering it is never counted and
is discarded when it reaches the head.

The metadata and flag of a completed element reach their tables of 4 x 32 flop entries in the cycle
after its last beat is classified, from a write register, so the decode of the tenant and slot
starts from flops. The head selection and a matrix completion in that cycle read the element from
the write register. The head register holds the previous cycle's candidate, so a channel-count
lookup is requested only when that candidate was a buffered element, never for a stale or unwritten
table entry. The compare of the candidate's tag with the live channel job (``live_hit``) is also
formed when the buffer is empty after the retire, from such an entry, but only a valid candidate is
accepted or discarded. The result of a lookup is kept while the candidate has its tag. It is dropped
when the buffer empties or an element of another tag becomes the candidate, so a later job with the
same tag never finds it.

The antenna ingress is built from two modules, so that each can be laid out alone, and
``spt_ingress_ant`` only connects them. ``spt_ingress_ant_table`` contains the element metadata, the
coverage flags with their clear register and the a-priori flags of ``spt_ingress_ant_apri``, every
search of these tables, and the head read of each tenant. ``spt_ingress_ant_stream`` contains the
input stage, the classification and its write register, the channel-count table, the sample RAM and
the per-tenant head state. In each cycle the stream module sends the table the write register and
each tenant's read slot, occupancy, retire bit and candidate slot. The table returns the candidate
element, whether it is still in the write register, its unit flag, the count of waiting elements for
a completed matrix and the a-priori acceptances, all combinationally.

The done tag is the tag of the oldest element in the antenna buffer, or the stream's ingest position
when the buffer is empty. It lags the buffer by one cycle and never moves back between tenant resets.

In the reduced build the ingress keeps the R rows of a group record in a row RAM per tenant and turns
them into a store record through the level-constant unit, one R entry a cycle. The record takes the
tenant's next free slot and is committed in the cycle before its record-done event, so before the
first vector of its group is offered. A cancel in any earlier cycle stops the commit, and a close
from the record-done cycle on gives the slot back through a release entry. Each vector beat becomes
one store entry, written in the cycle after the beat.

The ingress holds 64 vector credits per tenant and counts a credit back in the cycle after the
``sto_vec_pop`` pulse. The store gives the credit when its place can be written again, which is after
the read, so the ingress needs no timing margin of its own (see spt_rstore). A group keeps one credit
in reserve for its release entry from the commit of its record to its last vector. A vector that is
not the last of its group is therefore offered only while two credits are free, so that a close in
mid-group never waits for a credit. Between groups and while the rows of a record arrive, the
tenant-ready bit needs a free slot and one credit.

A beat of the next job that cuts an open group is judged by the bit alone. Its release entry takes
the reserve credit, and the group's slot is freed only when that entry reaches the head of the queue.
The new record therefore asks the level-constant path for its commit only while the tenant has a free
slot, a free credit and no release entry waiting. Until then the record stays in the row RAM, which
no other record of the tenant can write because the bit is low. A cancelled record asks at once,
since it writes nothing.

Job tracking
~~~~~~~~~~~~

``spt_ingress_jobs`` reads every submitted job once through the desc read port, in tag order per
tenant, and broadcasts it from a register to the tracker of every stream (``spt_ingress_track``). A
malformed job is broadcast without a read. A job is therefore known on every stream at most 7 cycles
after ``desc_ing_next_tag_i`` moves, whatever closes happen meanwhile, which meets the 8 cycles after
the SUBMIT answer that the interface specification gives. Submits are far further apart than that,
so one read in flight per tenant is enough.

Each tracker keeps per tenant a window of the six oldest jobs that its stream carries and has not
closed, in flops, and the later ones in a list of 64 entries per tenant in RAM. The ingest job is the
first entry of the window and the next job the second. A close shifts the window by one, or by two
when a beat of the next job also closes that job, so the next job is the ingest job in the cycle
after the close. A broadcast job goes straight into the window when the tenant's list is empty and
the window has room, and into the list otherwise. The list entries alternate between two RAM banks,
so the list refills the window with up to two jobs a cycle, for one tenant a cycle, round-robin over
the tenants whose window has room. The read is decided from registers only, so a close does not
reach the RAM pins, and its jobs enter the window in the cycle after it. Two closes a cycle then
leave at least two jobs in a window of six, so the ingest and next jobs are valid whenever two jobs
are known and not closed on the stream.

The a-priori tracker carries flagged jobs only. The front-end tracker of the reduced build keeps the
whole queue entry, because a group record takes its constants from the ingest job. The other
trackers keep only the fields that the classification reads (``spt_ing_job_t``). The ingest position
is the tag of the ingest job. With the window empty it is the tag after the last close while the
list holds jobs, and otherwise the first job not yet broadcast, so it passes malformed jobs and, on
the a-priori stream, unflagged ones.

Job closes
~~~~~~~~~~

Each stream writes its closes, with the accepted count and the fault, into a close RAM of its own
(``spt_ingress_jobs``), and a job is reported closed once every stream has closed it, in tag order
per tenant. A beat that cuts the ingest job and closes its own job gives two records in one cycle,
and this can repeat in every cycle for as long as jobs are queued, so the RAM has two banks of
128 words and both records are written in the cycle after they arrive. A tenant's records take
the banks in turn, and a flop per job and stream remembers the bank. A word holds the records of
slots 2i and 2i+1 in its two halves and is written with a bit mask, so every slot has a place of
its own in each bank. Both slots of a pair can be live in one bank at the wrap of the tags, when
one stream runs ahead of another past jobs that leave it no record. A tenant reset starts the
tenant's turn at bank 0. The a-priori stream is the last stream in both builds, and the emitter
counts an unflagged job as closed on it. A malformed job never gets a close record, and an unflagged job none
on the a-priori stream, so the closed position of each stream follows the emitter past such a job.
Otherwise a run of 128 of them would wrap the tag window and show a later job as closed, and the
antenna buffer would look up a channel count before that job's record is written. The accepted
count is the least over the streams that carry the job. Each close record also holds a
rank, the number of other streams whose ingest position had already passed the job. A stream closes
a job once, so ranks order the closes in time, equal ranks meaning the same cycle, and the job's
fault is the fault of the lowest rank, the first stream on a tie.

A-priori intake
~~~~~~~~~~~~~~~

``spt_ingress_apri`` classifies an a-priori beat against the tenant's ingest and next flagged job.
In the array build the beat passes the input stage above and is classified in the cycle after it
arrives, like the antenna and channel beats, so the tenant bits of TUSER select among the per-tenant
tables from flops. Classified in its arrival cycle, the beat would have the input delay, the
classification and the close record register of ``spt_ingress_jobs`` in one cycle, which
leaves too little setup margin for wires. In the reduced build a beat is classified in its arrival
cycle, because the front-end bit and the pairing of a vector with its unit count the units whose
last beat arrived in the previous cycle. The earlier beats of a unit wait in a staging register per
tenant. The last beat of a unit loads a write register with the stream bytes and the job's QAM
fields, and in the next cycle the bytes are unpacked into layer order on their way into the unit RAM
(4 x 32 x 512 bits). The tag and element index of the unit go into a table of 4 x 32 flop entries in
the cycle in which the beat is classified.

Each tenant's buffer has three pointers: the write slot, the read slot of the next unit to pair,
and the oldest slot not yet released. A unit that is paired or passed over moves the read slot, and
the release pointer follows one unit a cycle, each step a pulse on ``ing_apri_release_o``. A pairing
in a cycle without a backlog is released in the same cycle.

The tenant-ready bit counts the units held, the partial unit included, after the beats and releases
of the previous cycle. The reduced build keeps it in a flop. In the array build the beat of the
previous cycle is still in the input register, so the bit is decoded from the counts and from the
classification of the registered beat. Only flops feed the decode, and the bit therefore has no path
from an input port. Unit completion and the last element of a job are decoded per tenant from the
beat counts and the job fields, and the registered beat only selects them, so the decode stays
short. The same decode gives the bit that the input stage samples for the overrun rule. The streams
of each build are all classified with the same delay after arrival, so the ranks of their close
records order faults by arrival cycle.

The consumer of the units reports a position, a tag and an element index: in the array build the
oldest element of the antenna buffer (or the stream's position when it is empty), in the reduced
build the front-end parser's job and next vector. The waiting units before that position will never
be paired. They form a prefix of the waiting units, so the read slot passes all of them in one
cycle, by their count. A vector in the reduced build can therefore always take the unit at the read
slot. The element index takes part in the comparison because the antenna buffer can discard an
element before its unit arrives.

In the array build the antenna buffer shows a flagged element only when the unit at the read slot
(the one after it, when the shown element is popped in that cycle) carries the element's tag and
index. The beat-0 read of the rotation reads the unit at the read slot, and the block comes out
zero for an unflagged element. A flagged element at the head without a unit is discarded once the
job has closed on the a-priori stream. That close is seen a cycle late, so that a unit written in
the closing cycle has reached the element's flags. ``spt_ingress_ant_apri`` keeps two flags per
buffered element: its unit has arrived, and it is flagged and not yet counted. The written element
looks up its unit among the waiting units, and a written unit looks up its element among the
buffered ones. An element is counted in ELEMS_IN in the cycle in which it is covered and has its
unit, which is always before the rotation can take it, whereas unflagged elements keep the coverage
counting above.

In the reduced build a vector of a flagged job takes the unit at the read slot when its tag matches
and reads its block, which is written with the vector entry a cycle later. Because the bit may offer
the vector in the cycle after the unit's last beat, while the unit is still in the write register,
the read takes the block from the write register then. Once the job has closed short, a vector
without a unit is discarded and sets the parser's discard flag, under which the job's beats are
taken unparsed until its TLAST or a cut. The front-end bit takes the a-priori stream's count of
units for the parser's job and its close after the beat of the same cycle.

spt_qrd (array build)
---------------------

Sorted regularized modified Gram-Schmidt on 72 rows with 16 complex MAC lanes (one column operation
takes five cycles), an exact reciprocal and square-root unit, and ``spt_lvlconst`` for the level
constants. It picks a tenant by weighted deficit in QR cycles among tenants with a complete matrix, a
free Q buffer and a free R slot, fetches the job through the desc read port, and writes Q to the
rotation and the R slot record to the store.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ingress matrix interface, desc read port
     - in/out
     -
     - as above
   * - ``qrd_rot_q_wr_en_o``, ``_tenant_o``, ``_buf_o``, ``_col_o``, ``_data_o``
     - out
     - 1, 2, 2, 3, 64 x spt_cplx16_t
     - write one Q column (sorted layer) of a Q buffer, row i in bits [32i+31:32i]
   * - ``qrd_rot_q_commit_o``, ``_tenant_o``, ``_meta_o``
     - out
     - pulse, 2, spt_qbuf_meta_t
     - the buffer at the tenant's Q write pointer is complete
   * - ``rot_qrd_qbuf_free_i``
     - in
     - 4
     - pulse, the tenant's oldest Q buffer is free
   * - ``qrd_sto_slot_wr_en_o``, ``_tenant_o``, ``_slot_o``, ``_beat_o``, ``_data_o``
     - out
     - 1, 2, 3, 4, 256
     - write one beat of an R slot record
   * - ``qrd_sto_slot_commit_o``, ``_tenant_o``, ``_meta_o``
     - out
     - pulse, 2, spt_slot_meta_t
     - the slot at the tenant's slot write pointer is complete
   * - ``sto_slot_avail_i``, ``sto_slot_next_i``
     - in
     - 4, 4 x 3
     - tenant has a free slot, and its index

The sequencer issues one chunk of 16 rows a cycle, and the working-matrix read takes one cycle. The
MAC lanes and the pivot unit are pipelines of registered stages. No stage holds a whole product and
its carry-propagate sum. Each product is split into two halves at a bit of its narrower operand, and
the halves are added in the next stage, inside the sum that the stage forms anyway.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``spt_qrd_lanes``
     - ``spt_qrd_pivot``
   * - 1
     - chunk a, pivot q and the multiplicand x (a for a dot, conj(r) for an update)
     - multiplier operands (pivot entries and the reciprocal for q, or each entry twice for the norm)
   * - 2
     - the four products of x conj(q) per lane, each in halves for bits 0 to 7 and 8 to 15 of q
     - 32 products in two halves, for bits 0 to 11 and 12 to 23 of the second operand
   * - 3
     - lane sums plus 2^14 (real) or 2^14 - 1 (imaginary), kept for an update, and sums of four
       lanes
     - the 32 q products, or eight sums of four squares
   * - 4
     - update result, written back or to the pivot unit, or the chunk sum of a dot
     - q rounded and written, or two half sums
   * - 5
     - dot accumulated over the five chunks, r clamped
     - norm accumulated over the five chunks

For an update x conj(q) is conj(r q), so the lanes add the shifted imaginary part instead of
subtracting it. Its constant 2^14 - 1 makes that shift the exact negative of rnd(im(r q), 15). A dot
starts its sum at 2^14 less 80 times the lane constant, which cancels the constants of the column.
The pivot operand and product registers load every cycle and their flags say which are valid.

The square root takes nine radix-8 iterations, of which the first is a table on the top six norm
bits in the start cycle, then normalization, the divisor multiples and five radix-16 division steps.
Each iteration and each division step forms the remainder of every digit at once and keeps the
largest digit whose remainder is not negative. The operand registers of the square root load in
every idle cycle, and so do the sequencer's copies of the load-time norms, QAM orders and first
pivot, because the group start depends on the tenant's flush bit and slot availability at the
unit's ports. The sequencer picks the next pivot from the sign of norm - ``|r|^2`` - best, which is
formed in parallel with the downdated norm. The squares of r are registered in halves, split at
bit 12, and both sums subtract the halves directly.

A pivot step runs as follows. The pivot column is updated first and its norm follows the update
through the pivot unit. The square root and the reciprocal of that norm run while the other columns
are updated. The q pass starts in the cycle in which the reciprocal is seen and issues one chunk a
cycle on a counter of its own. The dots of the step start three cycles after the first q chunk, so
they overlap the q pass and each dot chunk still finds its q chunk written when the lanes take it.
A dot never reads a column before its update is written, because dots and updates run in the same
column order at one chunk a cycle. The first dot issues at least eight cycles after the first non-pivot
update, and an updated chunk can be read six cycles after its update issues.

spt_lvlconst is shared with the reduced-build ingress. It takes one R entry a cycle (``in_diag_i``,
the entry, the QAM of its column, the regularization variance and 8 user bits) and returns after a
fixed latency of 19 cycles either the scaled off-diagonal entry Rs or the ``spt_layer_const_t`` of a
diagonal.

The center scale takes the last 14 of those cycles. The leading ones of rd and e give the exponent
before any division. With both aligned at their leading ones, bitlen(rd 2^26 / e) is bitlen(rd) -
bitlen(e) + 26, plus one when the aligned rd is not below the aligned e, so csx follows from two
leading-one detectors and one 36-bit comparison in two stages. A quotient of more than 36 bits,
or e = 0, gives csm = 2^19 - 1 and csx = 17. A radix-4 restoring divider of ten stages then forms
floor(rd 2^(26 - csx) / e) as 20 quotient bits, of which the top one is zero unless the scale
saturates. The shift of
the dividend lands on rd when csx is at most 6 and on e otherwise, so no bit of rd is lost and the
partial remainders stay below 2^38.

spt_rot (array build)
---------------------

Q^H y with 64 complex MAC lanes and an adder tree, one output layer a cycle, and four Q buffers per
tenant. The Q buffers are one RAM of 128 rows of 2,048 bits, addressed by tenant, buffer and column
(4 x 4 x 8), and every row is used. With ``SPT_ASAP7_MACROS`` the RAM wrapper maps it to 32
``fakeregfile_128x64`` macros side by side, each holding 64 bits of every row. The write port is
registered once ahead of the RAM (``spt_rot_qbuf``), so a column is written one cycle after the QR
sends it, and it is first read two cycles after the commit of its matrix at the earliest. It picks an element
by weighted deficit in rotation cycles among tenants whose next element is accepted, whose Q buffer
for that element is complete, and who have a vector credit in the store.

The QR reserves a Q buffer when it picks the matrix, one group ahead of the compute, and the rotation
frees it after the group's last element. A buffer is therefore held through the compute of the group
ahead of it, its own compute and its rotation. At 4 layers and G = 32 that is 198 + 198 + 128 cycles
and the latencies between them, which is more than two QR groups. With two buffers a tenant would
have none free at the QR decision that follows two of its own groups, and a tenant of weight 2 could
not keep its share. Three buffers let one tenant take every group while its rotation keeps up.

Each tenant has four buffers for two reasons. The fourth lets the QR compute one more group ahead of
the tenant's rotation, so a weighted tenant whose rotation falls behind, for example behind another
tenant's elements or its own full vector queue, can still take its next QR group. It also costs no
RAM, because the buffer index takes two address bits in any case. A RAM for three buffers has the
same 128 rows and the same 32 macros, with a quarter of its rows never written. The fourth buffer
adds one state and metadata entry (33 flops) per tenant in the rotation and a third bit to each
tenant's count of reserved buffers in the QR arbiter.

Before it rotates an element, the rotation compares the tenant's oldest Q buffer with the element.
Tags compare modulo 256 within a window of 128. A buffer of an older job, or of an older group of the
same job, is stale: it is freed, and a release entry for its R slot is written to the store. A
buffer that matches is used, and it is freed after the element with ``last_of_group``. The vector
entry carries ``slot_last_use`` on that element.

A job cut inside a group, or one whose last groups get no elements, has no newer element to retire its
buffers when it is the tenant's last job, or when the next job has no elements and its matrices wait
for a Q buffer. A full buffer whose job is older than the ingress done tag is therefore also stale.

The stale and match terms are formed from the ingress element fields even while no element is
offered, and those fields are then stale or unwritten. A request from either term needs an offered
element, and the charge of a done buffer does not depend on them.

The antenna read tenant and beat are driven straight from flops. The read enable and the pop are
formed from the load flops and gated by the loading tenant's flush bit, and between loads the enable
also follows that tenant's element valid. The four beats of a granted element are read in four
consecutive cycles, and the element is popped with the beat-3 read. While no load is reading, beat 0
of the element shown by the last loaded tenant is read in every cycle. A grant to that tenant in
such a cycle takes this read, so beats 1 to 3 follow in the next three cycles and one tenant alone
starts an element every four cycles. A grant to any other tenant reads beats 0 to 3 in the four
cycles after the grant, and a beat-0 read that no grant takes is dropped. A load may be granted in
the cycle of the previous beat-3 read, but not to the tenant being popped, because its next element
is shown only in the following cycle. Two tenants that take turns therefore also keep the antenna
reads back to back.

The element's last column step and the release of its y buffer are registered one step ahead, so the
decision reads them from flops. The arbiter forms each tenant's charged deficits without the
ingress element, with and without a refill and for a charge of one and of the head's layers, so
that the head classification of the element and the grant only select one of them. Each tenant's token is
likewise formed before the grant selects it. A tenant whose load is reading cannot be
granted, but it still blocks the refill while its deficit is positive, as it would if it were
requesting. Otherwise a tenant with no deficit left could be refilled in the cycle of another
tenant's pop, and the shares would drift from the weights.

The a-priori block of an element arrives one cycle after the beat-0 read that its load takes, and it
is written into a queue of four blocks in flops. Blocks leave the queue in load order, each in the
cycle of its element's vector write, eight cycles after the element's last column step, and a
release entry is written with zeros. Four places are enough. The second load after an element uses
the same y buffer, so it reads its beat 0 no earlier than that element's last column step, and
beat-0 reads are at least four cycles apart. At most three more blocks therefore arrive while one
waits for its vector write.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ingress element interface, Q buffer write port, ``rot_qrd_qbuf_free_o``
     - in/out
     -
     - as above
   * - ``ing_rot_apri_rd_data_i``
     - in
     - 512
     - a-priori block of the element whose beat 0 was read in the previous cycle
   * - ``rot_sto_vec_valid_o``, ``_tenant_o``, ``_entry_o``, ``_apri_o``
     - out
     - pulse, 2, spt_vec_entry_t, 512
     - write one entry to the tenant's vector queue, with the element's a-priori block
   * - ``sto_vec_pop_i``
     - in
     - 4
     - pulse, one place of the tenant's queue is free again (a credit back; 64 credits per tenant at
       reset)

spt_rstore
----------

Per tenant eight R slots (records of up to 11 words of 256 bits) and a 64-entry vector queue, both in
RAMs, with slot metadata in flops. The slot RAM is split into an even-word and an odd-word bank, each
written one word a cycle, so that a load beat reads word 2b from one bank and word 2b + 1 from the
other in the same cycle. Slots are allocated and freed in ring order per tenant. A slot is
freed when an element with ``slot_last_use`` has been fully loaded, or when a release entry for it
reaches the head of the queue; the store consumes release entries by itself. It streams the load
beats of an issued element onto the load bus.

A vector entry is written to its RAM in the cycle of the write. Its kind, slot and last-use flag,
which the head decision reads from flops, are written in the next cycle from a registered copy of the
port, and the entry is counted in the queue only then. An entry written into an empty queue is
therefore at the head two cycles after its write. The slot metadata is likewise written in the cycle
after the commit, which is before the head of any entry that points to the slot can show it. The
head metadata (``sto_sch_head_meta_o``, with its a-priori bit) is also driven for an empty queue or a
release entry at the head, from an unwritten or freed slot, and is read only with
``sto_sch_head_valid_o``.

An element leaves the head of its queue when the scheduler issues it, but the store reads its vector
only when the element's load starts. The load path holds one started element and one pending
command, so an issued entry is read up to ``elem_load_beats(8, 1)`` + 2 = 10 cycles after its issue,
when a flagged 8-layer element starts its load after the previous element and a gap cycle. Behind an
unflagged 8-layer element the wait is at most ``load_beats(8)`` + 2 = 9 cycles. The place of an
entry is therefore handed back to the writer, as a ``sto_vec_pop_o`` pulse in the next cycle, only by
the read of a vector entry or by the consumption of a release entry, never at the issue. Writers keep
no timing margin of their own, and a delayed read only delays the credit.

The a-priori RAM is addressed like the vector RAM. It is written from the same registered copy of
the port, in the same cycle, with every entry, and the block of an unflagged element or a release
entry is zero. A load reads it with the vector, in the first cycle of the element, only when the slot
metadata marks the element flagged, and keeps the block in a register until its words go out. An
unflagged element leaves the RAM unread, so one read pointer and one credit cover both RAMs.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``fe_sto_slot_wr_*``, ``fe_sto_slot_commit*``
     - in
     -
     - slot write port and commit, from the qrd (array) or the ingress (reduced, ``ing_sto_*``)
   * - ``sto_slot_avail_o``, ``sto_slot_next_o``
     - out
     - 4, 4 x 3
     - free slot and its index
   * - ``fe_sto_vec_*``, ``sto_vec_pop_o``
     - in/out
     -
     - from the rot (array) or the ingress (reduced), ``fe_sto_vec_apri_i`` (512) beside the entry
   * - ``sto_sch_head_valid_o``, ``sto_sch_head_meta_o``
     - out
     - 4, 4 x spt_slot_meta_t
     - the head of the tenant's queue is an element ready to load, and its slot's metadata
   * - ``sch_sto_issue_valid_i``, ``_tenant_i``, ``_engine_i``, ``_ctx_i``, ``_rob_i``
     - in
     - 1, 2, 4, 3, 8
     - load the head element of the tenant into that context
   * - ``sto_sch_issue_ready_o``
     - out
     - 1
     - an issue is taken in this cycle
   * - ``sto_eng_load_valid_o``, ``sto_eng_load_o``
     - out
     - 1, spt_load_beat_t
     - load bus, one beat a cycle, no back pressure

An element is loaded as a sequence of 256-bit words, in order: the header (``spt_load_hdr_t`` in
the low bits), ceil(n/2) constant words (sorted layer 2i in bits [119:0] and 2i+1 in bits [247:128],
each ``spt_layer_const_t``), ceil(n(n-1)/10) words of Rs (five ``spt_cplx24_t`` a word at
[48m+47:48m], upper triangle row by row, k ascending and m > k ascending), and ceil(n/5) vector words
(five entries a word, the same packing). ``load_words(n)`` in the package gives their number. The
load bus is 512 bits wide and carries two words a beat, word 2b in bits [255:0] of beat b and word
2b + 1 in bits [511:256], so an element takes ``load_beats(n)`` = ceil(``load_words(n)`` / 2) beats
(2, 2, 3, 3, 4, 5, 6 and 7 beats at n = 1 to 8). The upper half of the last beat is zero when
``load_words(n)`` is odd. The header's qam field carries all eight entries of the descriptor, its
perm entries from n upward are unused, and its budget field is the element's effective budget. An R
slot record holds the header's job part in word 0, then the constant and Rs words in the same
layout, and is written one word a cycle.

An element of a flagged job (``apri`` in the header's job part) carries ``apri_words(n, 1)`` more
words after its vector words: word 0 of its a-priori block (bits [255:0]) and, above 4 layers, word
1 (bits [511:256]). Its words and beats are ``elem_load_words(n, 1)`` and ``elem_load_beats(n, 1)``
(2, 3, 3, 4, 5, 6, 7 and 8 beats at n = 1 to 8). The a-priori words start in either half of a beat,
depending on the parity of ``load_words(n)``, and never in the header beat. The upper half of the
last beat is zero when ``elem_load_words(n, 1)`` is odd.

The bus carries beats of one element back to back. Two elements for the same engine are separated
by at least one cycle without a beat for that engine, because the engine's row copy of the first
element reads its staging registers in the cycles after its last beat. Elements for different
engines follow each other without a gap. The store inserts the gap when the pending element goes to
the engine that takes the last beat of the current one.

One gap cycle is enough for every pair of layer counts. The copy reads sorted layers 2p and 2p + 1
in the (p + 1)-th cycle after the last beat. Beat b of the next element comes b + 2 cycles after
that beat at the earliest and writes the constants of layers 4b - 2 to 4b + 1 at the end of its
cycle, and its Rs and vector words come later. An element that ends while the copy of the previous
one still runs has at most two layers. Its single-pair copy then reads in the cycle of the next
element's header beat, before that beat's write. Without the gap, the second beat of the next element
would overwrite layers 4 and 5 of an element with five or more layers before their copy. An element therefore occupies the bus for at most
``load_beats(n)`` + 1 cycles, which is within max(4, n) at every n, and the load path carries one
element in at most max(4, n) cycles whatever engines are chosen.

The a-priori words of a flagged element come after every word that the row copy reads, so the same
gap serves flagged elements. A flagged element occupies the bus for ``elem_load_beats(n, 1)``
cycles, or one more when the next element goes to the same engine, which is 5 cycles at 4 layers and
9 at 8 layers. With the gap the load path is therefore one cycle slower than max(4, n) from 4 layers
up. At 4 layers it still carries a flagged element at least every 5 cycles (76.8 million a second),
and every 4 cycles, the rotation's rate, while consecutive elements go to different engines.

spt_sched
---------

One issue decision a cycle. It keeps each tenant's deficit, node credit, context count and reorder
allocation pointer, each engine's free contexts (a bitmap), and the owner of every context. The
context for an issue is the lowest free one of the chosen engine.

The store head is registered before the decision. Its lending bit (budget at most LEND_LIMIT) is
reset and is cleared while the head is not valid, because the budget of an empty head comes from a
slot entry that may never have been written.

The scheduler also watches the header beats on the load bus. While a tenant is in reset, a context
of the tenant that no header has reached is taken back, one a cycle, lowest engine and context first,
because the store drops the loads of a tenant in reset and that engine will never report the context
free.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - store head and issue interface
     - in/out
     -
     - as above
   * - ``eng_sch_node_valid_i``, ``eng_sch_node_tenant_i``
     - in
     - 16, 16 x 2
     - one node expansion per engine and cycle
   * - ``eng_sch_ctx_free_valid_i``, ``eng_sch_ctx_free_ctx_i``
     - in
     - 16, 16 x 3
     - pulse, a context of that engine is free again
   * - ``egr_sch_rob_free_i``
     - in
     - 4
     - pulse, one reorder entry of the tenant retired
   * - ``sto_sch_load_start_valid_i``, ``_engine_i``, ``_ctx_i``
     - in
     - 1, 4, 3
     - a header beat is on the load bus for that context
   * - ``sch_csr_nodes_o``
     - out
     - 4 x 5
     - node expansions of the tenant this cycle
   * - ``sch_csr_ctx_held_o``
     - out
     - 4 x 8
     - flop, the contexts the tenant holds
   * - ``sch_eng_credit_o``
     - out
     - 4
     - flop, the tenant's node credit was above zero in the previous cycle and it was not in reset

spt_engine
----------

One tree-search engine: ``spt_tse`` (context store, six-stage partial-distance pipeline, eight
contexts with credited tenants first, list), ``spt_rts`` (counter-hypotheses, bit selection and
constrained-search control) and ``spt_llr`` (one LLR a cycle). The backend decodes the engine field
of the load bus and passes each engine its own beats with the field at zero, so all sixteen instances
are one module without parameters.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``sto_eng_load_valid_i``, ``sto_eng_load_i``
     - in
     - 1, spt_load_beat_t
     - load bus (beats for this engine only)
   * - ``sch_eng_credit_i``
     - in
     - 4
     - tenants with credit, whose contexts expand first
   * - ``eng_sch_node_valid_o``, ``eng_sch_node_tenant_o``
     - out
     - 1, 2
     - a node expansion of a live context this cycle
   * - ``eng_sch_ctx_free_valid_o``, ``eng_sch_ctx_free_ctx_o``
     - out
     - pulse, 3
     - a context is free (its last result beat was taken, or it was killed)
   * - ``eng_egr_res_valid_o``, ``eng_egr_res_o``, ``egr_eng_res_ready_i``
     - out/in
     - 1, spt_result_beat_t, 1
     - result beats; ready is the arbiter's grant
   * - ``eng_csr_flush_done_o``
     - out
     - 4
     - the engine holds nothing of the tenant

The engine registers the flush bits and each context's credit bit, so both act one cycle after they
arrive and stay off the issue path. A context of a tenant in reset is killed in the second cycle of
the flush. Its expansions in flight are squashed and it is reported free. A context that is still
loading is freed at once, because the store cuts the remaining beats of a tenant in reset from the
first flush cycle. A result beat of a killed context can still be offered in the first two cycles of
the flush, and the egress drops it.

Each context keeps the issue fields of its current level in a register beside its depth
(``level_q``): the sorted layer, its QAM order, the leaf flag and the allowed points, which are the
order's points cut to the constraint mask at the constrained level. The register is written in the
same cycles as the depth. At the start of the list phase and of each constrained search it takes the
root level. At a write-back it takes the level one down, the open level above or its own value,
picked by the outcome from levels formed beforehand. The issue step therefore only selects a
context's register after the round robin, and the issue cycles and results are those of the fields
formed from the depth. The checker of ``spt_tse`` compares the register with those fields in every
phase from the search to the results.

``spt_tse`` contains only the instances of five modules and the wires between them. ``spt_tse_ctx``
holds the context state, the flush and credit flags, the issue pick, the write-back outcome, the free
and node reports, and the two row RAMs and the partial-distance RAM, whose addresses come from the
issue pick and the write-back in the same cycle. The others are the loader (``spt_tse_load``), the
a-priori blocks (``spt_tse_apri``), the partial-distance pipeline (``spt_tse_pd``) and the list
(``spt_tse_list``).

Each context keeps its element's a-priori block in flops (``spt_tse_apri``), in tree order: bit
position (7 - k) * 8 + part * 4 + i holds the byte of label 2i + part of original layer perm[k]. The
loader stages a flagged element's bytes in one row per sorted layer, taken from the block word that
holds the layer's original index as that word arrives, with the labels past the layer's order set
to zero. It writes the stage to the context's block in the first cycle of the row copy, and it
writes zeros for an unflagged element. The copy starts at most two cycles after the element's last
beat, and the next element's a-priori words reach the stage in the third cycle after that beat at
the earliest, so one stage serves every pair of layer counts at the one-cycle gap of the load bus.
In the three cycles after the write, the context's list radius (C + amax) v is formed from the
block's largest magnitude, long before the first leaf of the search.

The penalty is formed beside the distance in the same six stages, and each stage's new logic works
in parallel with the distance path of that stage.

.. list-table:: Partial-distance pipeline of ``spt_tse_pd``
   :header-rows: 1

   * - Stage
     - Distance
     - Penalty
   * - issue
     - row and partial-distance reads, and the symbols registered
     - the level's four bytes from the block, addressed by context, sorted layer and part
   * - 1
     - symbols decoded to shifts, shifted Rs parts in a carry-save tree
     - magnitude and sign of each byte, and v of the context
   * - 2
     - two partial sums and the residual b
     - |a| v for each of the four labels
   * - 3
     - center, b^2 and the cross term
     - pd plus the cost of labels 0 and 1 for each of their four value pairs, and the cost of
       labels 2 and 3 for theirs
   * - 4
     - increment of every symbol value and the child choice
     - pd + pen(s) for every symbol value, picked by the child with its increment
   * - 5
     - q = pd + inc_d
     - p = (pd + pen) + inc_d

Stage 1 has no multiplier. Every symbol value is zero or odd and at most 15 in magnitude, so each
product of an Rs part with a symbol is a sum of at most three signed shifts of that part, by 0, 2,
and 3 or 4 bits. The issue step registers the symbols, and stage 1 pairs each Rs part with its
multiplier for the residual part (for the real part re(Rs) takes sym_re and im(Rs) takes -sym_im,
for the imaginary part re(Rs) takes sym_im and im(Rs) takes sym_re) and decodes each multiplier into
those shifts while the row is read. Zero is the only even value, and above bit 0 the magnitude of an
odd value is its bits inverted by its sign, so the decoding has no carry. Stage 1 forms six shifted
parts for each Rs entry, inverted where the shift is negative, and adds those of each half with the
half's count of negated shifts, which supplies the +1 of each inversion. The low half holds entries
0 to 3 and the high half entries 4 to 6. A tree of 3:2 compressors takes the 25 rows of the low half
to two in seven levels, and the two rows of each half are registered. Stage 1 begins at the row
read, so it has no room for a carry-propagate add. Stage 2 adds each pair of rows into its partial
sum, and the sums are exact because they cannot exceed the 34-bit width. The residual is then formed
as the inverse of ~ybar + low + high, which equals ybar - low - high, so it takes one row of 3:2
compressors and one add with no carry-in. The checker of ``spt_tse_pd`` holds every issued symbol
to the values that have a decoding.

Stage 3 forms the center from a product of 26 by 23 bits. The mantissa csm is shifted left by the
two low bits of csx in stage 2, from the registered constants and away from the residual, and the
product is then shifted right by 24 - 4 csx[4:2], which takes one of five values. Each of the five
shifts is saturated to 16 bits beside the others, and the high bits of csx pick one. The center
needs no more than 16 bits, because s0 and dir depend on it only up to the clamp to the largest
symbol.

The partial sums and the residual of stage 2, the eight energy terms of stage 3, the sixteen scaled
sums of stage 4 and the two sums of stage 5 (q and p) end in a prefix adder (``spt_tse_pd_add``),
because the generic mapping of the flow turns a plain add into a ripple chain. The adder is a
Kogge-Stone tree, except for the energy terms. These take its sparse form (Han-Carlson), which has
one level more and about half the prefix nodes, to keep ``spt_tse_pd_terms`` under the layout
size.

Writeback compares both sums with the context's radius. When q reaches the radius the level's
remaining children are dropped as before. When only p reaches it, the child yields nothing, and the
next child of the same level follows, or the search moves up when the level has none left.
Otherwise p is the child's partial distance, or its metric when it is a leaf. For an unflagged
element every cost is zero, so p equals q.

For layout, ``spt_tse_pd`` is cut after the stage-4 flops into two parts that it instances.
``spt_tse_pd_terms`` holds the issue step, stages 1 to 3 and the stage-4 flops, and
``spt_tse_pd_child`` holds the logic of stages 4 and 5 with ``spt_tse_order``. The cut moves no
register and adds no cycle. It is placed there because a part is timed with a quarter of the period
at each port, and the logic of stages 2 and 3 takes more than the other three quarters, while that
of stage 4 does not.

For an unflagged element ``spt_rts`` tests class 2 on all 64 positions in parallel as before. A
flagged element's test needs the product a v of every position, so ``spt_rts_apri`` runs it after
the list scan, one sorted layer a cycle. The first cycle forms s a v for the layer's eight
positions (s the sign of the ml label), and the next compares lambda_bar - s a v with
lambda_ML - T and lambda_ML + T, which is the test |E| < T. The init phase of a flagged element
therefore takes n + 1 more cycles, or one more when class 1 alone fills the K searches, because no
class-2 bit is then ever selected. The radius of each constrained search, lambda_ML + (C + |a_b|) v
saturated to 36 bits, is formed in the wait cycle of its start, for every element. Both work on
copies, registered a cycle behind the sequencer's context, of the context's block, ml labels and
constants. The block copy is selected by a second context register and the radius byte by a second
copy of the selected bit, so the 4,096 inputs of these selections load neither the sequencer's own
context nor its lambda row selection.

``spt_llr`` clips delta to the list radius and forms the byte in the same stage as before. With s
the sign of the ml label and Q the rounded quotient, it computes s clamp(Q - s a) with the clamp to
[-C, C]. This equals the specified clamp(s min(C + |a|, Q) - a), because the two differ only where
one of them saturates, and it needs only a subtraction of eight bits and two comparisons with bounds
taken from the previous stage. The a-priori byte is selected by a registered copy of the walk
position, one cycle after the lambda row. Unflagged elements keep their cycle timing in every part
of the engine.

``spt_rts`` is built from four parts so that each can be laid out on its own. Every register sits
in the same cycle as it would in one module, and only combinational logic crosses a part boundary,
so the parts add no cycle.

.. list-table:: Parts of ``spt_rts``
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - ``spt_rts_seq``
     - the sequencer and its round robin, the ml labels, the class bits left to select and the count
       of searches of each context, the leaf's label difference and the setup of each constrained
       search
   * - ``spt_rts_lambda``
     - the lambda RAM of the eight contexts in four groups of macro columns, each group with its own
       registered read request and copy of the sequencer's context, the read arbitration (leaf
       update, then the start read, then the row read of ``spt_llr``) and the read-then-write of the
       leaf update
   * - ``spt_rts_row``
     - the working row with the list scan, the context constants (valid positions and the class-2
       limit), both candidate classes of an unflagged element with the class-1 count against K, and
       the layer of the row that the flagged class-2 test reads
   * - ``spt_rts_apri``
     - the flagged class-2 test, one sorted layer a cycle, and the radius of each constrained search
   * - ``spt_rts`` own logic
     - the second context register with its selection of the a-priori block, the lambda of the
       selected bit, and the constants of the sequencer's context for the other parts

The flagged class-2 test reads the working row through ``spt_rts_row``. ``spt_rts_apri`` sends the
layer in the cycle that forms its products, and ``spt_rts_row`` registers that layer's eight lambdas
and valid bits beside them, so the row of 2,368 bits and its select do not enter the compare. The
row and its valid positions do not change from the first class cycle to the cycle after the last,
because the scan and the clear take other states of the sequencer, which changes its context only
when idle. Therefore the registered layer equals the one the compare read when the layer was
selected in its own cycle. A checker bound to ``spt_rts`` compares the two in every stage cycle.

spt_egress
----------

Round-robin result arbiter over the 16 engines, per-tenant reorder buffers (256 entries of up to 4
beats, in a RAM), in-order retirement, and the output stream.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - engine result interface
     - in/out
     - 16 x
     - as above
   * - ``m_axis_llr_*``, ``llr_tenant_ready_i``
     - out/in
     -
     - output stream
   * - ``egr_sch_rob_free_o``
     - out
     - 4
     - pulse per retired entry
   * - ``egr_desc_sent_valid_o``, ``_tenant_o``, ``_tag_o``
     - out
     - pulse
     - element sent (at its last beat)
   * - ``egr_csr_elem_out_o``, ``egr_csr_exhausted_o``
     - out
     - 4, 4
     - counter events

The output picks the next element among tenants whose read-ahead registers are full and whose
tenant-ready bit is high in that cycle, round-robin after the tenant picked last, and the element's
first beat is in the output register in the next cycle. The flush bit of a tenant stops the pick
from its first cycle, which is the cycle of BVALID. An element picked before that, even in the cycle
before, is already in the output path and is sent in full. A last beat taken while the flush bit is
high raises no sent event, so that element is neither counted nor reported to the descriptor queue.
A result beat granted while the flush bit of its tenant is high is dropped.

Each tenant has its own reorder RAMs, a data RAM of 1,024 x 128 bits (16 macros) and a meta RAM of
256 x 17 bits (8 macros). Each RAM has its own read-request register, so the read selection ends at
flops and no address bit drives more than 16 macros. Read data is returned two cycles after the
request. To keep the beats of an element back to back, the first two beats and the meta word of
every complete head are read ahead into registers of its tenant through the tenant's own ports, so
the read-ahead of one tenant never waits for another. Beat 0 and the meta word are read in the first
cycle in which the head's done flag is set, beat 1 in the next cycle, and the registers are full two
cycles later. When an element is picked, its first beat is loaded into the output register and its
second beat into a register of the output stage, and beats 2 and 3 are read in the pick cycle and
the cycle after. A stream read takes the tenant's port ahead of its read-ahead, so after an element
of four beats the tenant's next read-ahead starts one cycle later. Every stream beat is written into
the two-entry beat FIFO, and a beat that goes straight to the output register is popped in the same
cycle. The FIFO holds beats 2 and 3 while TREADY is low, so it needs no room check.

The done flag of an element is set two cycles after its last result beat is taken, and the read-ahead
takes four more cycles, which gives the six cycles of the pick rule in the interface specification.
The head pointer moves in the pick cycle and the next head is read ahead from the following cycle,
which gives five cycles from one pick of a tenant to its next, or six after an element of four
beats. With one tenant alone, the output therefore takes an element at most every 5 cycles, or every
6 cycles for elements of four beats. The throughput target needs one element every 8 cycles.

The done flags (four tenants of 256) are written only from flops. The liveness of a result beat is
taken from the flush bit in its grant cycle and registered with the beat, the flush bit that clears a
tenant's flags is registered, and the flag of a retired head is cleared in the cycle after the pick
from a registered tenant and index. The pick itself depends on TREADY and the tenant-ready bits, and
would otherwise decode all 1,024 flags from the ports.

A-priori path
-------------

A flagged job's a-priori units enter on ``s_axis_apri`` and follow its elements to the engines. The
descriptor's APRI bit travels in ``spt_desc_t``, the queue entry, the R slot header
(``spt_slot_hdr_t.apri``) and the slot metadata (``spt_slot_meta_t.apri``), and the ingress learns
which queued jobs are flagged from ``desc_ing_apri_o``. Units of an unflagged element are never
stored, and every block of such an element is zero wherever it is read.

The a-priori block of an element is 512 bits in layer order rather than in the stream's packed byte
order: byte 8l + j is the a-priori LLR of label j of original layer l, zero for labels from Qm of
that layer on and for layers from n on. The ingress unpacks each unit into this form, so the
rotation, the store, the load bus and the engines see one fixed layout. Word 0 of the block is bits
[255:0] (layers 0 to 3) and word 1 bits [511:256] (layers 4 to 7).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``desc_ing_apri_o``
     - desc to ing
     - 4 x 64
     - bit (t, slot) set while the job in that slot is queued and flagged
   * - ``s_axis_apri_*``, ``apri_tenant_ready_o``
     - in/out of ing
     - 128, 16, 10
     - the a-priori stream, both builds
   * - ``ing_rot_elem_o.apri``
     - ing to rot
     - 1
     - the element belongs to a flagged job
   * - ``ing_rot_apri_rd_data_o``
     - ing to rot
     - 512
     - a-priori block of the element whose beat 0 was read, one cycle after that read, as the
       antenna data (array build)
   * - ``rot_sto_vec_apri_o``, ``ing_sto_vec_apri_o``
     - rot or ing to sto
     - 512
     - a-priori block written with a vector entry, at the same queue entry (zero for a release entry)
   * - ``ing_apri_release_o``
     - ing, open in the core
     - 4
     - pulse, one a-priori unit of the tenant left its buffer (taken with its element or discarded)
   * - ``ing_csr_apri_in_o``, ``ing_csr_apri_drop_o``
     - ing to csr
     - 4, 4
     - an a-priori beat taken or dropped, in the cycle after its arrival (APRI_IN and APRI_DROPPED)

The ingress keeps 32 a-priori units per tenant in a RAM of 4 x 32 blocks of 512 bits. In the array
build an element of a flagged job is handed to the rotation only once its unit is there, and the
rotation carries the block from the beat-0 read to the vector write. In the reduced build a vector of
a flagged job is taken only when its unit is there, and the ingress writes the block with the vector
entry. The store keeps the blocks in a RAM of 4 x 64 x 512 bits beside the vector queue, written at
the vector's entry, so one queue, one credit and one read pointer serve both.

A flagged element's load carries ``apri_words(n, 1)`` more words after its vector words, one at up
to 4 layers and two above, so ``elem_load_words`` and ``elem_load_beats`` in the package give its
length: 4 beats at 4 layers and 8 at 8 layers. An unflagged element's load is unchanged. The
scheduler charges ``elem_load_beats`` plus the coded bits at issue.

The engine keeps the block with the context. In its six-stage pipeline the child's penalty, the sum
of |a| over the disagreeing labels of the level times v, is formed beside the distance increment,
and the radius comparisons of both partial distances are made in the last stage. The repeated-tree
search forms the class-2 test and each selected bit's radius from the block, and ``spt_llr`` forms
the posterior magnitude, the extrinsic value and the byte.

Timing contracts
----------------

- The rotation reads the four antenna beats of an element in four consecutive cycles and pops the
  element with the beat-3 read. It may also read beat 0 of a shown element and not go on, and it
  reads only shown elements. The ingress shows its next element in the following cycle and holds
  the head until it is popped.
- ``sto_slot_avail`` and ``sto_slot_next`` change in the cycle after a commit, so a writer does not
  sample them in its own commit cycle. The QR waits three cycles after a pop or a commit before it
  arbitrates the same tenant again.
- ``sto_sch_issue_ready`` does not depend on the request, and the scheduler issues only for a tenant
  whose ``sto_sch_head_valid`` is high in that cycle. The header beat leaves three cycles after the
  issue. A slot is freed when the last beat of its last-use element is on the bus, and a release
  entry is taken only when no load of its tenant is in flight.
- ``rot_qrd_qbuf_free`` is sent only after the last column read of that buffer.
- The level-constant unit has a fixed latency of 19 cycles.
- An engine takes only load beats with its own index, in order from the header to the beat marked
  last, and no other element for the same engine interleaves with them. The cycle after the beat
  marked last carries no beat for that engine.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Organization
   * - descriptor queues
     - desc
     - 256 x spt_job_t, 1R1W
   * - antenna buffers
     - ing
     - 4 x 32 x 4 beats of 512 bits, 1R1W
   * - channel buffers
     - ing
     - 4 x 2 x 64 beats of 256 bits, 1R1W
   * - Q buffers
     - rot
     - 4 x 4 x 8 columns of 2,048 bits, 1R1W
   * - R slots
     - sto
     - 2 banks (even and odd words) of 4 x 8 x 8 words of 256 bits, 1R1W
   * - vector queues
     - sto
     - 4 x 64 x spt_vec_entry_t, 1R1W
   * - a-priori blocks beside the vector queues
     - sto
     - 4 x 64 x 512 bits, 1R1W
   * - a-priori buffers
     - ing
     - 4 x 32 x 512 bits, 1R1W
   * - engine contexts
     - eng
     - per engine 8 contexts of R, constants and vector
   * - a-priori blocks
     - eng
     - per engine 8 x 512 bits, in flops
   * - leaf lists
     - eng
     - per engine 8 x 16 leaves
   * - reorder buffers
     - egr
     - 4 x 256 x 4 beats of 128 bits, 1R1W
