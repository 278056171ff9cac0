Spinetail-MIMO interface specification
======================================

Spinetail-MIMO is a soft-output MIMO detector for up to four tenants. A tenant's driver writes a job
descriptor into its register page and submits it, then streams channel estimates and antenna samples
(array build) or rotated front-end data (reduced build). The block detects every resource element
with a max-log list sphere search followed by a repeated-tree search for the counter-hypotheses that
the list misses, and returns 8-bit LLRs on one output stream, in each tenant's submission order. A
job may also carry a-priori LLRs from the tenant's decoder, and the block then returns extrinsic
LLRs, so that detection and decoding can iterate.

This document fixes everything that can be observed at the ports and registers. Every LLR byte and
flag is defined bit for bit, so a transaction-level model written from this document predicts the
output exactly, including elements whose search was cut short by the node budget.

Clock and reset
---------------

The block has one clock, ``clk``, at 384 MHz, and one asynchronous active-low reset, ``rst_n``. The
release of ``rst_n`` is synchronized inside the block by two flops and registered once more for each
unit, so every unit leaves reset on the third rising edge after ``rst_n`` rises. While ``rst_n`` is
low and until that release, every TREADY, every tenant-ready bit, AWREADY, WREADY and ARREADY are low, every TVALID, BVALID and RVALID
is low, and ``irq`` is zero. The first cycle after the release accepts an AXI4-Lite access and a
stream beat.

Ports
-----

.. list-table:: Ports of spt_top_array and spt_top_reduced
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Build
     - Use
   * - ``clk``
     - in
     - 1
     - both
     - clock
   * - ``rst_n``
     - in
     - 1
     - both
     - asynchronous reset, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - in/out
     - 16 address, 32 data
     - both
     - AXI4-Lite control (AWADDR, AWVALID, AWREADY, WDATA, WVALID, WREADY, BRESP, BVALID, BREADY,
       ARADDR, ARVALID, ARREADY, RDATA, RRESP, RVALID, RREADY; there are no AWPROT, ARPROT and WSTRB
       pins, because the block ignores protection and every write writes a whole register)
   * - ``s_axis_ant_tdata``, ``_tuser``, ``_tlast``, ``_tvalid``, ``_tready``
     - in
     - 512, 10
     - array
     - antenna samples
   * - ``ant_tenant_ready``
     - out
     - 4
     - array
     - tenant can take one more element
   * - ``s_axis_chan_tdata``, ``_tuser``, ``_tlast``, ``_tvalid``, ``_tready``
     - in
     - 256, 10
     - array
     - channel estimates
   * - ``chan_tenant_ready``
     - out
     - 4
     - array
     - tenant can take one more channel matrix
   * - ``s_axis_fe_tdata``, ``_tuser``, ``_tlast``, ``_tvalid``, ``_tready``
     - in
     - 256, 10
     - reduced
     - group records and rotated vectors
   * - ``fe_tenant_ready``
     - out
     - 4
     - reduced
     - tenant can take one more group record or vector
   * - ``s_axis_apri_tdata``, ``_tkeep``, ``_tuser``, ``_tlast``, ``_tvalid``, ``_tready``
     - in
     - 128, 16, 10
     - both
     - a-priori LLRs of flagged jobs
   * - ``apri_tenant_ready``
     - out
     - 4
     - both
     - tenant can take one more a-priori unit
   * - ``m_axis_llr_tdata``, ``_tkeep``, ``_tdest``, ``_tuser``, ``_tlast``, ``_tvalid``, ``_tready``
     - out
     - 128, 16, 2, 10
     - both
     - LLR bytes, one packet per element
   * - ``llr_tenant_ready``
     - in
     - 4
     - both
     - consumer can take one whole element for that TDEST
   * - ``irq``
     - out
     - 4
     - both
     - level interrupt per tenant

Input streams
-------------

Every input beat carries TUSER = ``{tenant[1:0], tag[7:0]}`` (tenant in bits 9:8). TLAST marks the
last beat of a job on that stream. An input TREADY is high whenever the block is out of reset, so
flow control is per tenant, through the tenant-ready bits.

A unit of input is one element (antenna stream, four beats), one channel matrix (channel stream,
8n beats for the layer count n of its job), one group record (1+n beats) or one rotated vector
(one beat) on the front-end stream, or one element's a-priori LLRs (a-priori stream, ceil(B/16)
beats for the B coded bits of an element of its job). A source may start a unit for tenant t only in a cycle in which
the tenant-ready bit of t is high, and must then send the rest of the unit. It may pause with TVALID
low and interleave beats of other tenants. The first beat of a unit that arrives while the bit is
low is an overrun (see Errors). The R rows of a group record are not judged by the bit. The exact
rule of each bit follows the stream formats below.

Antenna stream (array build). An element is four beats. Beat k carries receive ports 16k to 16k+15.
Port 16k+m sits in bits [32m+31:32m], with I in the low half and Q in the high half, each a signed
16-bit code whose value is code/2^11 in the units the harness uses. A job is 4N beats.

Channel stream (array build). A channel matrix H is 64 rows by n columns and is sent column by column,
eight beats a column. Beat 8j+b carries rows 8b to 8b+7 of column j, row 8b+m in bits [32m+31:32m]
packed as above. Column j is original layer j. A job carries M = ceil(N/G) matrices, one per group of
G consecutive elements, so it is 8nM beats. The antenna and channel streams are independent, and a
source must not make one wait for the other.

Front-end stream (reduced build). For each group, a group record of 1+n beats, then one beat for each
element of the group. A job is ceil(N/G) group records with N vectors in total.

.. list-table:: Front-end beats
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - record header
     - [3k+2:3k], k = 0..7
     - detection order: sorted layer k is original layer perm[k]; must be a permutation of 0..n-1;
       entries k >= n are ignored
   * -
     - [59:32]
     - regularization variance in code^2 units, zero for an unregularized R
   * - R row k (k = 0..n-1)
     - [32j+31:32j], j = 0..7
     - R[k][j] as signed 16-bit I (low) and Q (high) codes; entries j < k and j >= n are ignored; the
       diagonal R[k][k] is real and positive, its Q half is ignored
   * - vector
     - [32k+31:32k], k = 0..7
     - rotated sample of sorted layer k, signed 16-bit I and Q codes; lanes k >= n are ignored

A-priori stream (both builds). It carries only flagged jobs (see Jobs). A unit holds one element's
a-priori LLRs in exactly the byte order and beat packing of the output stream: byte i of the element
sits in beat i/16, bits [8(i%16)+7 : 8(i%16)], so a job is N ceil(B/16) beats. Each byte is a signed
LLR a with the output's scale, one LSB 0.25 in natural log units, positive favouring bit 0, and -128
is allowed. Bytes of the last beat from B on are ignored, and the block does not use TKEEP, which a
source drives as the output does. The a-priori stream is independent of the other streams, may run
ahead of them by as many units as the tenant's a-priori buffer holds, and never waits for them.

A record header whose order is not a permutation, or a diagonal that is zero or negative, is a
format fault of the job (code 12). The fault is taken on the beat that carries it, the record header
for a bad order and R row k for a bad R[k][k]. The job closes on that beat without committing the
record, and the later beats of the job are dropped and counted.


Tenant-ready bits. Every tenant-ready bit is low while the block is in reset, while its tenant is
disabled (the bit follows TENANT_EN from the cycle given under Register map), and from the first
cycle of a tenant reset through the first cycle after it ends. The end of a tenant reset clears
TENANT_EN, so the bit stays low until the tenant is enabled again. In every other cycle the bit of
tenant t in cycle c follows the rules below. A beat of t is a cycle in which TVALID is high and
TUSER names t, and the bit in a beat's cycle is the value on the port in the cycle in which the beat
arrives. Whether a beat is taken, dropped or closes its job follows Beat handling under Jobs.

Room comes back to a buffer on the release events below. They happen inside the block, and each
is seen at a port of the ingress unit (spt_ingress), where a testbench can observe it. A tenant
reset empties every buffer of the tenant, and an event of a tenant in reset has no effect.

.. list-table:: Release events
   :header-rows: 1

   * - Event
     - Build
     - Seen at spt_ingress in cycle r
     - Counted by the bit from
   * - the rotation takes the tenant's oldest element
     - array
     - ``ing_rot_elem_valid_o[t]`` and ``rot_ing_elem_pop_i[t]`` high
     - cycle r+1
   * - an element is discarded because its group's matrix or its a-priori unit will never arrive
     - array
     - ``ing_ant_discard_o[t]`` high
     - cycle r+1
   * - the QR takes the tenant's oldest matrix
     - array
     - ``ing_qrd_matrix_valid_o[t]`` and ``qrd_ing_matrix_pop_i[t]`` high
     - cycle r+1
   * - the store gives back the place of a vector that it has read
     - reduced
     - ``sto_vec_pop_i[t]`` high
     - cycle r+1
   * - a group record is done, committed or cancelled
     - reduced
     - ``ing_fe_record_done_o[t]`` high
     - cycle r+1
   * - a release entry is written for a group left open
     - reduced
     - ``ing_sto_vec_valid_o`` high, ``ing_sto_vec_tenant_o`` = t, entry kind release
     - cycle r
   * - an a-priori unit leaves the tenant's a-priori buffer (taken with its element, or discarded)
     - both
     - ``ing_apri_release_o[t]`` high
     - cycle r+1

Antenna and channel bits (array build). Each beat passes an input register, so it reaches the buffer
state in the cycle after it arrives, and the bit, a flop, shows the change one cycle later. For
tenant t and cycle c, U is the number of units that the tenant holds, a partial unit counted as one,
after every beat of t that arrived in cycle c-2 or earlier and every release event of t in cycle c-1
or earlier. The capacity is 32 elements on the antenna stream and 2 matrices on the channel stream.
The bit is high in cycle c exactly when U is less than the capacity and the arriving-beat term does
not hold. The term holds when all of the following are true:

- a beat of t with TLAST low arrived in cycle c-1;
- the bit of t was high in cycle c-1;
- no unit of t is partial in U;
- U is one less than the capacity.

The term counts a unit that such a beat starts one cycle before U does. It looks only at TVALID,
TLAST and the tenant of the beat, not at its tag. A beat changes U as follows, from the second cycle
after its arrival, and every release event lowers U by one.

.. list-table:: Antenna and channel beats and the count U
   :header-rows: 1

   * - Beat of t
     - Change of U
   * - taken as the first beat of a unit, TLAST low
     - one more, a partial unit
   * - taken as the last beat of a unit, with or without TLAST
     - none, the unit is complete
   * - TLAST on any other beat (early TLAST)
     - the partial unit, if there is one, is removed, and the beat starts no unit
   * - tag of the next job (cut)
     - the partial unit, if there is one, is removed, and the beat is then judged as the first beat
       of a unit of the next job by the other rows
   * - first beat of a unit while the bit is low in its cycle (overrun)
     - none
   * - dropped on arrival (tenant disabled or in reset, unknown tag)
     - none

Disabling a tenant changes no count. A partial unit stays partial, and the tenant's beats are
dropped until it is enabled again. Compared with a count of every beat up to cycle c-1, the bit is
low in cycle c although there is room in exactly two cases, each for that one cycle:

- The arriving-beat term holds in cycle c, and the beat of cycle c-1 is dropped for its tag.
- The beat of cycle c-1 removed a partial unit without starting another (an early TLAST, or a beat
  of the next job that carries TLAST or is an overrun), and U equals the capacity in cycle c, where
  U still counts the removed unit.

The bit is never high without room, so a source that starts units only while the bit is high is
not affected by these cycles.

A-priori bit (both builds). For tenant t and cycle c, U is the number of a-priori units that the
tenant holds, a partial unit counted as one, after every a-priori beat of t that arrived in cycle
c-1 or earlier and every a-priori release event of t in cycle c-1 or earlier. The bit is high in
cycle c exactly when U is less than 32. A beat changes U in the cycle after its arrival as an
antenna beat changes it (table above): a taken first beat of a unit adds one (a unit of one beat is
complete at once), an early TLAST or a beat of the next job removes the partial unit, and an overrun
or a dropped beat changes nothing. Every a-priori unit that is taken is held until its release
event, also when it is later discarded. The bit is never low with room. The rule is the same in both
builds, although the array build takes the a-priori stream through an input register like its other
input streams. An a-priori beat that is dropped is counted in APRI_DROPPED and in DROPPED, whatever
the reason (tenant disabled or in reset, unknown tag, unflagged job, overrun, beat after the close).

Antenna elements of a flagged job are not held back by the antenna bit. An element whose a-priori
unit has not yet arrived waits in the antenna buffer, as an element waits for its group's matrix,
and counts in U of the antenna bit like any other element.

Front-end bit (reduced build). The front-end stream has no input register. A beat is judged and
applied in its arrival cycle, and the bit of cycle c counts every beat of cycle c-1 or earlier. A
group record takes one of the tenant's R slots in the store, and every vector and every release
entry takes one place in the tenant's 64-entry vector queue. The ingress counts the free places as
credits. The credit count in cycle c is 64, less one for every vector of t taken in cycle c-1 or
earlier and for every release entry of t seen in cycle c or earlier, plus one for every
``sto_vec_pop_i[t]`` pulse in cycle c-1 or earlier. A tenant reset returns it to 64. The store gives
back a vector's place only after it has read the vector to load its element into an engine, so a
load that waits behind another element also delays the bit.

The tenant's parser is in the header phase at the start of a job, between groups and after every
close, in the row phase from a taken record header until the last R row, and in the vector phase
from a taken last R row until the group's last vector. A record is pending from the cycle after its
last R row is taken through the cycle of its record-done event. A release entry is pending from the
cycle after its group is left open through the cycle before the entry is seen on the vector port.
The bit of tenant t is high in cycle c exactly when no record and no release entry of t is pending
in cycle c and, with the phase as it stands after every beat of cycle c-1 or earlier:

- in the vector phase, at least two credits, or one when the next vector is the last of its group
  (element G-1 of the group or element N-1 of the job), and, when the job is flagged and open on
  the a-priori stream after every a-priori beat of cycle c-1 or earlier, more complete a-priori
  units of the job taken in cycle c-1 or earlier than vectors of the job taken in cycle c-1 or
  earlier;
- in the header and row phases, at least one credit, and ``sto_slot_avail_i[t]`` at spt_ingress was
  high in cycle c-1.

.. list-table:: Front-end beats and the bit
   :header-rows: 1

   * - Beat of t
     - Effect
   * - record header taken (bit high, valid order, TLAST low)
     - row phase
   * - last R row taken (positive diagonal, TLAST low)
     - record pending, vector phase
   * - vector taken (bit high)
     - one credit fewer, header phase after the last vector of the group
   * - close or cut in the vector phase (a vector taken with TLAST that is not the last of its
       group, an overrun vector, a beat of the next job)
     - the group is left open. When its record was done in that cycle or earlier, a release entry
       becomes pending and takes a place in the queue when it is written. Otherwise the record is
       cancelled and stays pending until its record-done event.
   * - close or cut in the row phase (TLAST, a format fault, a beat of the next job)
     - the partial record is dropped
   * - record header that is an overrun, has a bad order or carries TLAST
     - none

A beat of the next job is judged by the bit of its cycle as a record header, whatever unit the bit
was offered for, also in the middle of a group and when every R slot of the tenant is in use. When
the bit is low, the beat is an overrun of the next job. When it is high, the beat is taken as the
header of the next job's first record. That record can then find no room when its last R row
arrives, because the cut group gives back its places only as the store reads its vectors. It is kept
whole and pending until the store has room for it, and the bit stays low meanwhile.

Output stream
-------------

Each element leaves as one packet of ceil(B/16) beats, where B is the number of coded bits of the
element (the sum of the bits per symbol of its layers). LLR byte i sits in beat i/16, bits
[8(i%16)+7 : 8(i%16)]. TKEEP is all ones except on the last beat, where bit j is set for the bytes
that hold LLRs. TLAST marks the last beat. TDEST is the tenant. TUSER is
``{exhausted, last_of_job, tag[7:0]}``: exhausted is set when the element's node budget ran out,
last_of_job is set on the element whose index in its job is N-1, and tag is the job's tag.

LLR bytes come in original layer order. Layer 0 gives bytes 0 to Qm0-1 for its bits b0 to b(Qm0-1),
layer 1 follows, and so on. Bit labels are those of the QAM mappings in 3GPP TS 38.211, section
5.1.

The block chooses an element of tenant t only in a cycle in which ``llr_tenant_ready[t]`` is high.
The element starts in the next cycle, with its first beat on the port, and the whole element is then
sent without interleaving another. TREADY stalls the stream as a whole. Within a tenant, elements
leave in job order and element order.

Between tenants the block chooses round-robin among candidates. Tenant t is a candidate in cycle n
when all of the following hold:

- ``llr_tenant_ready[t]`` is high in cycle n and the tenant is not in reset.
- The last result beat of the tenant's next element was taken by the egress in cycle n-6 or
  earlier. A result beat is taken in the cycle in which its engine offers it and the egress grants
  it (``eng_egr_res_valid`` and ``egr_eng_res_ready`` of that engine both high).
- The tenant's previous element was chosen in cycle n-5 or earlier, or in cycle n-6 or earlier if
  it had four beats.

The output is free for a new element in a cycle in which TVALID is low, or in which the beat on the
port is the last beat of its element and TREADY is high. In every cycle in which the output is free
and at least one tenant is a candidate, the block chooses the first candidate after the tenant it
chose last, in the order 0, 1, 2, 3, 0. It chooses in no other cycle. After a reset of the block the
search starts at tenant 1, and a tenant reset does not change the order. The traffic of the other
tenants and TREADY have no effect on whether a tenant is a candidate.

Register map
------------

All registers are 32 bits wide. Unused bits read as zero and ignore writes. Address bits 1:0 are
ignored. A write to a read-only register is answered OKAY and changes nothing. CTX_QUOTA values
above 128 are stored as written and act as 128. An access to an address not listed is answered with SLVERR, as is
a refused submit. AW and W may arrive in either order. The block serves one access at a time, so
BVALID and RVALID are never high in the same cycle. A read is served ahead of a write when its AR
handshake comes before the first cycle in which AWVALID and WVALID have both been asserted for that
write. Otherwise the write is served first, which includes a read and a write that are both pending
in one cycle. A read returns the register as it stands after every write served before it. A write
takes effect at the clock edge that raises BVALID, so the block acts on the new value from the first cycle in which BVALID is
high, however long BREADY stays low. The tenant-ready bits follow a TENANT_EN write from that cycle.

The global page is at 0x0000. Tenant t's page is at 0x1000 * (t+1).

.. list-table:: Global page
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5350544D
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [0] 1 for the reduced build, [15:8] 16 in every build, [23:16] contexts per engine (8)
   * - 0x008
     - TENANT_EN
     - RW
     - 0
     - [t] tenant t enabled
   * - 0x00C
     - TENANT_RST
     - W1S, RO
     - 0
     - [t] writing 1 starts a reset of tenant t; reads 1 while it is in progress
   * - 0x010
     - QUANTUM
     - RW
     - 1024
     - [15:0] DRR quantum in engine cycles (a write of 0 stores 1)
   * - 0x014
     - LEND_LIMIT
     - RW
     - 512
     - [19:0] largest effective budget that may use lent contexts
   * - 0x018
     - CYCLES
     - RO
     - 0
     - [31:0] free-running cycle count, wraps
   * - 0x01C
     - FAULT_LOG
     - RO, read pops
     - 0
     - [31] entry valid, [27:24] fault code, [17:16] tenant, [7:0] tag; reading returns the oldest
       entry and removes it; an empty log reads 0
   * - 0x020
     - FAULT_LOG_STATUS
     - RO
     - 0
     - [4:0] entries held (0 to 16), [8] an entry was lost to a full log since reset (cleared by a
       global reset only)
   * - 0x030 + 4t
     - WEIGHT[t]
     - RW
     - 1
     - [3:0] DRR weight 1 to 15 (a write of 0 stores 1)
   * - 0x040 + 4t
     - CTX_QUOTA[t]
     - RW
     - 32
     - [7:0] engine contexts owned by the tenant (0 to 128)
   * - 0x050 + 4t
     - BUDGET_CAP[t]
     - RW
     - 0xFFFFF
     - [19:0] largest node budget a job of the tenant gets
   * - 0x060 + 4t
     - CLIP[t]
     - RW
     - 64
     - [6:0] LLR clip level in LSBs (a write of 0 stores 1)
   * - 0x070 + 4t
     - RTS_THR[t]
     - RW
     - 8
     - [6:0] repeated-tree-search threshold in LLR LSBs

.. list-table:: Tenant page
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - DESC_ELEMS
     - RW
     - 0
     - [15:0] element count N
   * - 0x004
     - DESC_GROUP
     - RW
     - 0
     - [15:0] channel-group size G
   * - 0x008
     - DESC_LAYERS
     - RW
     - 0
     - [3:0] layer count n
   * - 0x00C
     - DESC_QAM
     - RW
     - 0
     - [2l+1:2l] QAM of layer l: 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   * - 0x010
     - DESC_NVAR
     - RW
     - 0
     - [27:0] noise variance in code^2 units
   * - 0x014
     - DESC_LIST
     - RW
     - 0
     - [4:0] list size L
   * - 0x018
     - DESC_SPARSE
     - RW
     - 0
     - [4:0] sparse-bit count K
   * - 0x01C
     - DESC_BUDGET
     - RW
     - 0
     - [19:0] node budget per element
   * - 0x020
     - SUBMIT
     - WO
     -
     - any write submits the staged descriptor; reads return 0
   * - 0x024
     - NEXT_TAG
     - RO
     - 0
     - [7:0] the tag the next accepted submit gets
   * - 0x028
     - QUEUE
     - RO
     - 0
     - [6:0] jobs submitted and not yet completed, [8] queue full
   * - 0x02C
     - DONE_COUNT
     - RO
     - 0
     - [31:0] completed jobs, wraps
   * - 0x030
     - LAST_DONE
     - RO
     - 0
     - [31] valid, [11:8] fault code of that job, [7:0] tag of the last completed job
   * - 0x034
     - LAST_FAULT
     - RO
     - 0
     - [31] valid, [11:8] fault code, [7:0] tag of the last faulted job
   * - 0x038
     - CTX_HELD
     - RO
     - 0
     - [7:0] engine contexts the tenant holds (0 to 128)
   * - 0x03C
     - DESC_FLAGS
     - RW
     - 0
     - [0] APRI: the job carries a-priori LLRs and returns extrinsic LLRs
   * - 0x040
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] a job completed, [1] a job faulted
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - [1:0] enables of the status bits
   * - 0x050
     - ELEMS_IN
     - RW
     - 0
     - elements accepted at the input
   * - 0x054
     - ELEMS_OUT
     - RW
     - 0
     - elements sent on the output
   * - 0x058
     - NODES
     - RW
     - 0
     - node expansions spent on the tenant's elements
   * - 0x05C
     - EXHAUSTED
     - RW
     - 0
     - elements sent with the exhausted flag
   * - 0x060
     - FAULTS
     - RW
     - 0
     - jobs faulted
   * - 0x064
     - DROPPED
     - RW
     - 0
     - input beats dropped, on every input stream
   * - 0x068
     - REFUSED
     - RW
     - 0
     - submits refused
   * - 0x06C
     - APRI_IN
     - RW
     - 0
     - a-priori beats taken
   * - 0x070
     - APRI_DROPPED
     - RW
     - 0
     - a-priori beats dropped (also counted in DROPPED)

``irq[t]`` is a flop holding the OR over the bits of IRQ_STATUS AND IRQ_ENABLE of tenant t, loaded at
the same edge as IRQ_STATUS and IRQ_ENABLE, so it follows them in the same cycle. The counters
are 32 bits and wrap. Writing a counter clears it. An increment in the same cycle as a clearing write
is applied after the clear, so the counter then holds that increment. DROPPED, APRI_IN and
APRI_DROPPED count a beat in the cycle after its arrival, on every input stream and in both builds,
so a read whose AR handshake comes in that cycle or later includes it. Writing 1 to an IRQ_STATUS bit
in the same cycle as the event that sets it leaves the bit set. The staging registers keep their
values after a submit, so a driver rewrites only the fields that change.

CTX_HELD counts the contexts that the tenant holds as defined under Engine-cycle accounting and
scheduling, from the issue of an element until its context is reported free. An issue adds one to
the count from the next cycle, and each context reported free subtracts one. A read returns the count
of the cycle after its AR handshake, so it includes every issue up to and including the handshake
cycle.
The count exceeds CTX_QUOTA only by contexts taken from the lendable pool, or after CTX_QUOTA has
been written below it. It is 0 when a tenant reset ends.

Jobs
----

Submit. A write to SUBMIT of tenant t is refused with SLVERR, counted in REFUSED, and queues
nothing when the tenant is disabled, in reset, or has 64 jobs submitted and not completed. Otherwise
the job takes the tenant's next tag (NEXT_TAG, which then increments modulo 256) and the queue slot
tag mod 64, and the write is answered OKAY. The job takes a snapshot of the tenant's CLIP, RTS_THR and
BUDGET_CAP at that moment, and every later stage uses only the snapshot. Tags continue across a tenant
reset and are reset to 0 only by ``rst_n``.

Validation. The job is malformed when any row below holds; the first row that holds gives its fault
code.

.. list-table:: Descriptor validation
   :header-rows: 1

   * - Code
     - Condition
   * - 1
     - N = 0
   * - 2
     - n = 0 or n > 8
   * - 3
     - G < Gmin(n), with Gmin = 8, 16, 24, 32, 48, 64, 80, 96 for n = 1 to 8
   * - 4
     - noise variance = 0
   * - 5
     - L = 0 or L > 16
   * - 6
     - K > 16
   * - 7
     - effective budget min(budget, BUDGET_CAP snapshot) < 2n

DESC_FLAGS has no invalid value, because its only field is one bit, and a flagged job is validated
by the same rows.

A malformed job is faulted at submit (logged, LAST_FAULT, FAULTS, IRQ_STATUS[1]) and is closed on
every input stream at once. Its input pointers skip it, beats with its tag are dropped and counted,
and it completes in order with its fault code and no LLRs.

Ingest. For each tenant and each input stream the block keeps an ingest job: the oldest submitted job
that is not yet closed on that stream. The next job is the first submitted job after it that is not
malformed. A beat of tenant t is handled as follows.

.. list-table:: Beat handling
   :header-rows: 1

   * - Beat
     - Action
   * - tenant disabled or in reset
     - dropped and counted
   * - tag of the ingest job
     - taken; see the unit rules below
   * - tag of the next job
     - the ingest job closes on this stream as if TLAST had come early (code 11), its partial unit
       is dropped, and the beat is judged as the first beat of a unit of the next job
   * - any other tag, or no ingest job
     - dropped and counted, no job faulted

DROPPED counts beats dropped on arrival only, not the beats of a partial unit thrown away at a close
or of a unit discarded after it was taken. APRI_IN counts every a-priori beat taken, also when its
unit is later discarded.

Every stream of the ingress knows a newly submitted job from 8 cycles after its SUBMIT write is
answered, whatever closes happen in the meantime. From then on the job's first beat is taken as the
first beat of a unit in any cycle after the close of the job before it, however short the jobs are.
A source must not send a job's beats before its SUBMIT write has been answered. A beat of the job
that arrives within those 8 cycles is either taken or dropped and counted as an unknown tag, and
which of the two is free.

A job closes on a stream when one of these happens, and each fault is the job's first fault only:

- its last expected beat arrives with TLAST: a clean close;
- its last expected beat arrives without TLAST: the close is clean for the data, and the job is
  faulted with code 9 (late TLAST). Later beats with its tag are dropped and counted;
- TLAST arrives on an earlier beat: code 8. A partial unit is dropped;
- a beat of the next job arrives: code 11, as above;
- the first beat of a unit arrives while the tenant-ready bit is low: code 10 (overrun). The beat is
  dropped and counted, and any partial unit is dropped.

A TLAST that completes a unit keeps that unit. When more than one stream faults one job, the fault
seen first is the job's code, and a tie in one cycle goes to the antenna or front-end stream, then
the channel stream, then the a-priori stream. A beat of the next job that is
itself an overrun or carries an early TLAST closes both jobs in that cycle. In the reduced build a
format fault wins over a TLAST on the same beat, and a TLAST on the last R row of a record closes the
job with code 8 without committing the record. Beats of a job after its close, the overrun beat
included, are dropped and counted.

The accepted elements of a job are those whose four antenna beats were received and whose group's
channel matrix was received completely (array build), or whose vector beat was received after its
group record (reduced build), and, for a flagged job, whose a-priori unit was received completely.
A job's ingest is complete when it has closed on every one of its streams. A faulted job still
delivers every accepted element, in order.

Flagged jobs. A job submitted with DESC_FLAGS[0] set is flagged, and it has the a-priori stream as a
third input stream. Every rule above applies to that stream as well, with these differences:

- An unflagged job is closed on the a-priori stream at submit, as a malformed job is on every stream,
  so the ingest job and the next job of the a-priori stream are always flagged jobs. A beat whose tag
  is that of an unflagged job is dropped and counted as an unknown tag, without a fault.
- When a flagged job closes on the a-priori stream after A complete units with A < N (codes 8, 10
  and 11), the other streams no longer wait for its a-priori units. Its elements from index A on are
  taken on the antenna or front-end stream by the usual rules and are then discarded, and none of
  them is counted in ELEMS_IN. In the array build an antenna element waits in the antenna buffer and
  is discarded when it reaches the head. In the reduced build vector A is judged by the bit and by
  the TLAST rules like any vector, but it takes no credit and writes no entry, and its group is left
  open as in a close in the vector phase. Unless vector A closed the job on the front-end stream,
  every later beat with the job's tag is then taken and discarded without being parsed, judged by
  the bit or counted in DROPPED. The job closes on the front-end stream at the first of these beats
  that carries TLAST, or at a beat of the next job as a cut. Meanwhile the parser is in the header
  phase, so the bit follows the header phase's rule. The job keeps the fault code of the a-priori
  stream, whose close came first.
- When a flagged job closes on another stream with fewer accepted elements than it has a-priori
  units, the surplus units, those buffered and those that arrive later, are taken and discarded.
- A beat of an unflagged job never closes a flagged job on the a-priori stream, and a flagged job
  that sends no a-priori beats stalls only its own elements.

For an unflagged job the block works as if every a-priori byte were zero, and every LLR byte is the
same as in a block without the a-priori stream. A flagged job whose a-priori bytes are all zero gives
the same bytes as the unflagged job.

Completion. A job completes when its ingest is complete and all its accepted elements have left on
the output, after every older job of the tenant has completed. Completion updates DONE_COUNT and
LAST_DONE and sets IRQ_STATUS[0]. A job fault updates LAST_FAULT, FAULTS and the fault log and sets
IRQ_STATUS[1] once the job and every older job of its tenant have closed on every stream, when one
of the job's closes carries a fault (at submit for a malformed job). The fault log is a 16-entry
FIFO shared by all tenants. A fault that finds it full is not logged there, and
FAULT_LOG_STATUS[8] is set. A fault that arrives in the same cycle as a read that pops a full log is
logged.

Numeric conventions
-------------------

All quantities are integers. A value in format Fk holds the real value times 2^k in units of the
sample code (for amplitudes) or the squared sample code (for energies and metrics). ``x >>> k`` is an
arithmetic shift right (floor division by 2^k), ``rnd(x, k) = (x + 2^(k-1)) >>> k`` rounds half up,
``sat_w(x)`` saturates to the signed w-bit range and ``usat_w(x)`` to [0, 2^w - 1].
``isqrt(x)`` is the floor of the square root and ``bitlen(x)`` is the position of the leading one
plus one (bitlen(1) = 1). Products, sums and comparisons are exact unless a rounding or saturation is
written.

The QAM order of a layer gives Qm bits, a PAM amplitude range A = 1, 3, 7 or 15 (the largest odd
integer per real dimension), an amplitude scale c = 46341, 20724, 10112 or 5026 (F16 of
1/sqrt(2(M-1)/3)), and an energy scale c2 = 32768, 6554, 1560 or 386 (F16 of 1/(2(M-1)/3)), for
QPSK, 16, 64 and 256-QAM. A symbol's real and imaginary parts are odd integers s in [-A, A].

Per-job constants
-----------------

At submit, from the noise variance v (code^2, F0), the clip level C and the threshold T of the
snapshot:

- sigma = isqrt(v * 256), F4;
- t = bitlen(v), inv_mant = min(2^17 - 1, floor(2^(t+16) / v)) (17 bits; the minimum matters only
  when v is a power of two), inv_shift = t;
- clip_radius = C * v and thr_radius = T * v, F2 metric units (36 bits), so one LLR LSB is v in
  metric units;
- budget_eff = min(budget, BUDGET_CAP snapshot).

The job part of the load header (``spt_slot_hdr_t``) carries all eight QAM fields of the descriptor,
the detection order with entries n to 7 zero, and budget_eff as its budget.

Sorted regularized QR (array build)
-----------------------------------

For each group the QR works on an augmented matrix of 72 rows and n columns with complex entries in
F4, saturated to 24 bits per part. Rows 0 to 63 of column j are H[i][j] * 16. Row 64+j of column j
is sigma (real), and every other row from 64 to 71 is zero. The norms are F8.

.. code-block:: text

   for each column j: norm[j] = sum over 72 rows of re^2 + im^2
   for k = 0 .. n-1:
     p = the unchosen column with the least norm[p], the lowest index on a tie; perm[k] = p
     nrm = sum over 72 rows of |a_p[i]|^2         (recomputed exactly from the current column)
     r = isqrt(nrm)                                (F4, R[k][k])
     t = bitlen(r); inv = floor(2^(t+17) / r)
     q_k[i] = sat16(rnd(a_p[i] * inv, t+2))         (F15, each part, all 72 rows)
     for each unchosen j in increasing index order:
       x = sum over 72 rows of conj(q_k[i]) * a_j[i]   (F19, exact complex sum)
       r_kj = sat24(rnd(x, 15))                      (F4, each part)
       a_j[i] = sat24(a_j[i] - rnd(r_kj * q_k[i], 15))   (complex product exact, then rounded)
       norm[j] = max(0, norm[j] - re(r_kj)^2 - im(r_kj)^2)
   R[k][m] = r_k,perm[m] for m > k

Q (the top 64 rows of q_0 to q_(n-1), F15) rotates each element of the group, and R goes through the
level constants below with a regularization variance equal to v. A zero norm cannot occur because
sigma is at least 16.

Rotation (array build). For every element, with y the 64 received codes (F0),
``ybar[k] = sat24(rnd(sum over 64 rows of conj(q_k[i]) * y[i], 11))``, F4. Entries k >= n are
written as zero, and the search reads none of them.

Reduced build. R[k][j] F4 is the stream's code times 16, ybar[k] F4 is the vector code times 16, the
regularization variance is the record's, and the order is the record's.

Level constants
---------------

The search uses R scaled by the symbol amplitude of each column. For sorted layers k and m > k, with
cm the amplitude scale of layer perm[m] and ck, c2k, Ak those of layer perm[k], and w the
regularization variance:

- ``Rs[k][m] = sat24(rnd(R[k][m] * cm, 16))`` per part, F4;
- ``rd[k] = usat24(rnd(R[k][k] * ck, 16))``, F4;
- ``sc2[k] = rnd(w * c2k, 14)``, F2;
- ``e[k] = usat36(max(0, rnd(rd[k]^2, 6) - sc2[k]))``, F2;
- ``g[k] = usat36(sc2[k] * Ak^2)``, F2;
- the center scale, held as a 19-bit mantissa ``csm[k]`` and a 5-bit exponent ``csx[k]``. With
  ``q = floor(rd[k] * 2^26 / e[k])``, ``csx[k] = min(17, max(0, bitlen(q) - 19))`` and
  ``csm[k] = min(2^19 - 1, q >>> csx[k])``. When e[k] = 0, csm[k] = 2^19 - 1 and csx[k] = 17.

The regularized R makes ||ybar - R s||^2 equal to ||y - H s||^2 + w ||s||^2 plus a constant. The
term -sc2 s^2 + g of every level removes the bias and keeps each increment non-negative, so the tree
metric is the ML metric plus a constant that cancels in every LLR.

Tree search
-----------

The tree has 2n real levels. Depth d = 2(n-1-k) is the real part of sorted layer k and depth
d = 2(n-1-k)+1 its imaginary part, so the search starts at the real part of layer n-1 and ends at the
imaginary part of layer 0. A path fixes integer symbols x[m] = sr[m] + j si[m].

Residual. At depth d of layer k, with the deeper layers m > k fixed,

- real part: ``b = sat26(re(ybar[k]) - sum over m > k of (re(Rs[k][m]) sr[m] - im(Rs[k][m]) si[m]))``;
- imaginary part: ``b = sat26(im(ybar[k]) - sum over m > k of (im(Rs[k][m]) sr[m] + re(Rs[k][m]) si[m]))``.

Increment of symbol s at that level, F2, 36 bits, without and with the a-priori penalty:

- ``dist = max(0, rnd(b*b - 2*b*rd[k]*s, 6) + e[k]*s*s + g[k])``;
- ``inc_d = usat36(dist)`` and ``inc = usat36(dist + pen(s))``.

The child's partial distance is ``pd_child = usat36(pd_parent + inc)``; the root's is 0.

A-priori penalty. Let a_j be the a-priori byte of label j of original layer perm[k] (zero for an
unflagged job), h_j = 1 when a_j < 0 and 0 otherwise, and label_j(s) the label of symbol s from the
table under LLR. The real part of the layer carries the even labels and the imaginary part the odd
labels, and

``pen(s) = v * sum over the labels j of the level of [label_j(s) != h_j] * |a_j|``

where v is the job's noise variance (code^2, F0). The sum is at most 512, and pen is exact. Every
penalty is an integer number of LLR LSBs in metric units, and it is never negative, so partial
distances stay monotone along a path.

Child order. ``c = (b * csm[k]) >>> (24 - csx[k])`` is the center in F8 symbol units. The first child is
``s0 = 2 * (c >>> 9) + 1`` clamped to [-A, A]. The direction is dir = +1 when c >= 256 * s0 and
dir = -1 otherwise. The children are visited in the order s0, s0 + 2 dir, s0 - 2 dir, s0 + 4 dir,
s0 - 4 dir and so on, skipping values outside [-A, A], until all 2^(Qm/2) values are used.
The exponent lets the center reach past the largest symbol on a weak layer, where e[k] is small
against rd[k]^2. At the cap, any nonzero b gives |c| of at least 4,095, so s0 is then an end symbol
and the children still come in increasing distance. Because s0 and dir depend on c only up to that
clamp, c may be saturated at any width of 14 bits or more.

Node expansion. One node expansion evaluates exactly one child: its increments, its partial
distances and their comparisons with the radius. It is the unit of the budget and of the engine-cycle accounting.
Moving up the tree after a pruned child or an exhausted level costs nothing.

List search. Radius starts infinite (larger than every 36-bit metric). The search is depth first:

.. code-block:: text

   nodes = 0; d = 0; pd[0] = 0; start the child order at depth 0
   loop
     if depth d has no child left:
       if d = 0: list phase complete
       d = d - 1; continue                       (next child of the parent's level)
     if nodes = budget_eff: budget exhausted, stop
     s = next child at d; nodes = nodes + 1
     q = pd[d] + inc_d(d, s); p = pd[d] + inc(d, s)   (saturating)
     if q >= radius: drop the rest of depth d; continue
     if p >= radius: continue                     (the child yields nothing, its siblings follow)
     if d = 2n-1: insert the leaf (p, path with s) in the list; update the radius; continue
     fix s at d; pd[d+1] = p; d = d + 1; start the child order at d

The list holds up to L leaves. A leaf goes into a free entry (the lowest free index) while the list
is not full, and otherwise replaces the entry with the largest metric (the lowest index among equal
metrics). After every insertion the radius is ``best + list_radius`` (saturating), and when the list
is full it is the smaller of that and the largest metric in the list. With amax the largest |a| over
the element's coded bits, ``list_radius = (C + amax) * v``, which is clip_radius for an unflagged
job. The ML leaf is the entry with
the smallest metric, the lowest index on a tie, and lambda_ML is its metric.

Counter-hypotheses. Every coded bit has a counter-hypothesis metric lambda_bar, initially the
smallest metric of a list entry whose value of that bit differs from the ML leaf's, or missing when
no entry differs.

Repeated-tree search. It runs only when the list phase completed without exhausting the budget. A bit
b is a candidate when its lambda_bar is missing (class 1) or when its provisional extrinsic metric is
small (class 2): with ``delta = lambda_bar - lambda_ML``, D = delta when the ML leaf's bit is 0 and
-delta when it is 1, and ``E = D - a_b * v`` (exact and signed), the bit is in class 2 when
``|E| < thr_radius``. For an unflagged job this is ``lambda_bar - lambda_ML < thr_radius``. Tree order lists the bits by depth, root first, and within a real level by label (the
real part of a layer carries its even labels b0, b2, b4, b6 and the imaginary part its odd labels,
in increasing order). The selected bits are the class-1 candidates in tree order followed by the
class-2 candidates in tree order, at most K of them in all. For each selected bit, in that order, the
search restarts at the root with:

- the radius ``min(lambda_bar, lambda_ML + bit_radius)``, or lambda_ML + bit_radius when
  lambda_bar is missing, where ``bit_radius = (C + |a_b|) * v`` and the sum saturates at 36 bits;
- at the bit's level, children whose label for that bit equals the ML leaf's are skipped at no cost;
- a leaf with p < radius goes into no list. For every bit whose value in the leaf differs from the ML
  leaf's, lambda_bar becomes min(lambda_bar, p). The radius becomes p.

The selection is made once, from the list. A later constrained search starts from lambda_bar as the
earlier ones left it. A level whose remaining children are all skipped by the constraint has no child
left, which costs nothing. The node count and the budget continue across the list phase and every
constrained search. When the
budget runs out in a constrained search, the search stops, what its leaves already gave is kept, and
the remaining selected bits are not searched. The element is then flagged as exhausted, as it is when
the budget runs out in the list phase (in which case no repeated-tree search runs and the ML leaf is
the best leaf found).

LLR. Bit b has the limit ``M = C + |a_b|`` (at most 255). When lambda_bar is missing, the posterior
magnitude is M. Otherwise ``delta = min(lambda_bar - lambda_ML, list_radius)`` and the magnitude is
``min(M, (delta * inv_mant + 2^(inv_shift+15)) >>> (inv_shift+16))``, so one LSB is 0.25 in natural
log units. The posterior LD is the magnitude when the ML leaf's bit is 0 and its negation when the
bit is 1, held as a sign and a magnitude of 8 bits, and a delta below zero gives magnitude 0. The extrinsic LLR is ``LE = LD - a_b``, formed
at 10 bits signed, and the byte is LE saturated to [-C, C], in two's complement. For an unflagged
job a_b = 0 and LE = LD. The quotient of every metric k * v by this scaling is at least k, so the
missing case and the clip of delta give the same magnitude as an unclipped delta would. The bits of a layer's real and imaginary symbols follow the labels of 3GPP TS
38.211 section 5.1, as in the table below.

.. list-table:: Bit labels of one real dimension (s is the odd integer symbol)
   :header-rows: 1

   * - QAM
     - labels (real part b0, b2, ...; imaginary part b1, b3, ... in the same pattern)
   * - QPSK
     - b0 = s < 0
   * - 16-QAM
     - b0 = s < 0; b2 = abs(s) = 3
   * - 64-QAM
     - b0 = s < 0; b2 = abs(s) >= 5; b4 = abs(s) in {1, 7}
   * - 256-QAM
     - b0 = s < 0; b2 = abs(s) >= 9; b4 = abs(s) in {1, 3, 13, 15}; b6 = abs(s) in {1, 7, 9, 15}

These follow from the 38.211 mapping, for example 64-QAM amplitude (1-2b0)(4-(1-2b2)(2-(1-2b4))).

Engine-cycle accounting and scheduling
--------------------------------------

Each tenant has a deficit D (signed, 24 bits, saturating), a weight w and an owned context quota.
An element of tenant t is contending when it is at the head of the tenant's rotated-vector queue, the
tenant is enabled and not in reset, the tenant has a free reorder entry (256 per tenant), and a
context is available to it. A context is available when the tenant holds fewer contexts than its
CTX_QUOTA, or when the element's effective budget is at most LEND_LIMIT and the lendable pool is not
used up. The lendable pool is 128 minus the sum of the CTX_QUOTA of the enabled tenants (at least
zero), and it is used by the contexts that tenants hold beyond their own quota. Contexts of an
enabled tenant are never lent, even when that tenant is idle. An element is contending only while
some engine had a free context in the cycle before. When the quotas of the enabled tenants add up
to more than 128, a tenant below its quota can therefore wait for a context, and no refill happens
while every context is held.

A contending tenant is eligible when D > 0. Among eligible tenants the scheduler issues round-robin,
starting after the tenant it issued last. At issue, D falls by the element's overhead, its load
beats plus its coded bits. The load beats are those of the 512-bit load bus, two 256-bit words a
beat: 2, 2, 3, 3, 4, 5, 6 and 7 at n = 1 to 8. An element of a flagged job also loads its a-priori
LLRs, one word at up to 4 layers and two above, which gives 2, 3, 3, 4, 5, 6, 7 and 8 beats. The
overhead at 4 layers of 64-QAM is therefore 3 + 24 = 27, or 4 + 24 = 28 for a flagged element. In
every cycle, D of each tenant falls by the node expansions its elements performed in that cycle. In
a cycle in which at least one tenant is contending and no contending tenant has D > 0, every enabled
tenant gets ``D = min(D + w * QUANTUM, w * QUANTUM)``, so saved credit never exceeds one quantum. A
tenant reset sets D to 0. The engine for an issued element is the one with the most free contexts in
the cycle before the issue, the lowest index on a tie, so a context freed in that cycle is not yet
counted. The scheduler makes no decision in the cycle after an issue.

Two tenants a and b are backlogged together over a window of cycles when both are enabled and not in
reset, WEIGHT and QUANTUM have not changed since the last refill or reset before the window, and
both are contending in every cycle of the window in which the deficits are refilled. Let S be the
engine cycles charged to a tenant within the window, its overheads at issue plus its node
expansions. Their service then stays within the share bound

``|w_b * S_a - w_a * S_b| <= w_b * (w_a * QUANTUM + V_a) + w_a * (w_b * QUANTUM + V_b)``

where V is a tenant's deepest overdraft, ``V = P + N - 1``. P is the largest overhead of one
element, 8 + 64 = 72 for a flagged element at 8 layers of 256-QAM. N is the most node expansions
that the tenant's elements in flight can still perform just after an issue, the issued element
included. It is at most the largest number of contexts the tenant holds times the largest effective
budget of its elements. The bound holds because D stays between -V and w * QUANTUM and a refill adds
w * QUANTUM to both tenants without loss. It assumes V below 2^23, where D saturates.

Node expansions inside the engines are ordered by a second counter per tenant, the node credit C
(signed, 24 bits, saturating). In every cycle, C of each tenant falls by the node expansions its
elements performed in that cycle, and nothing else is charged to it. In a cycle in which at least one
tenant holds a context and no tenant that holds a context has C > 0, every enabled tenant gets
``C = min(C + w * QUANTUM, w * QUANTUM)``. A tenant reset sets C to 0. A tenant holds a context from
the issue of an element until the context is reported free.

Inside an engine one context starts a node expansion in each cycle. A context can start one when it
is searching and its previous expansion has returned. Contexts whose tenant had C > 0 and was not in
reset two cycles earlier go first. The engine takes the first of them after the context that started
the last expansion, in cyclic order of context index, and only when none of them can start does it
take the first of the other contexts in the same order. An engine never idles while a context can
expand, and a tenant that has used more than its weighted share of node expansions expands only in
cycles that the other tenants cannot use.

The front end divides its time the same way, in its own cycles: the QR takes groups and the rotation
takes elements by weighted deficit among tenants whose work is ready and whose next downstream
resource is free. The QR charges a group its compute cycles and refills by WEIGHT x QUANTUM. The
rotation charges an element max(4, n) cycles and a release entry one, and refills by 32 x WEIGHT
cycles. Both cap saved credit at one refill.

Tenant reset
------------

Writing 1 to TENANT_RST[t] starts a reset of tenant t while the others run. From the next cycle
until the reset ends, the tenant's ready bits are low, its submits are refused, its input beats are
dropped, every unit drops the tenant's queued work and data, engine contexts of the tenant are killed
from the second cycle (expansions in flight are squashed), and no further element of the tenant is
sent. Completions of its jobs are not reported. A beat that arrived before the next cycle is part
of the tenant's data, also while an input register of the array build still holds it, so it is
dropped with that data and is counted in none of DROPPED, APRI_IN and APRI_DROPPED.

The next cycle is the one in which BVALID of the write is first asserted. An element of the tenant
that starts in that cycle or earlier is sent in full, however long TREADY holds it, because it was
chosen before the reset. Every other element of the tenant, whether in an engine, in the reorder
buffer or ready for the output, is dropped. For example, an element chosen in the cycle in which the
write is taken starts in the first cycle of the reset and is sent.

The reset ends when every unit holds nothing of the tenant, at most 2,048 cycles after it starts plus
the cycles in which the output stream is stalled by TREADY while an element of the tenant is on it.
TENANT_RST[t] then reads 0. The end of the reset wins over a write in the same cycle to a register
that the reset returns to its reset value, in the tenant's page or in the global page. The tenant's
counters keep counting during the reset and are cleared when it ends, but an element sent during the
reset is not counted in ELEMS_OUT or EXHAUSTED. The reset ends in its last cycle, the last one in
which TENANT_RST[t] holds 1. The clear in that cycle wins over every increment of the same cycle, so
a beat that arrived in the cycle before is not counted, and a beat that arrives in the last cycle is
counted after the clear. An element counts as sent in the cycle in which its
last beat is taken, so one whose last beat is taken in the first cycle of the reset or later is not
counted. ELEMS_IN counts an element when it is accepted, so until the reset ends it includes the
accepted elements that the reset drops. The tenant's staging registers,
queue, IRQ_STATUS, IRQ_ENABLE, counters,
DONE_COUNT, LAST_DONE, LAST_FAULT, WEIGHT, CTX_QUOTA, BUDGET_CAP, CLIP and RTS_THR return to their reset values,
its TENANT_EN bit is cleared, and NEXT_TAG keeps its value, so beats of old jobs cannot match a new
job. A write of 1 to TENANT_RST[t] while the reset is in progress has no further effect. The first
cycle after the reset ends accepts a write to the tenant's registers.

Errors
------

.. list-table:: Error handling
   :header-rows: 1

   * - Error
     - Action
   * - malformed descriptor
     - job faulted at submit with codes 1 to 7, completes in order, no LLRs
   * - submit to a full queue, a disabled tenant or one in reset
     - SLVERR, REFUSED counted, nothing queued
   * - beat whose tag is neither the ingest job's nor the next job's, or of an unflagged job on the
       a-priori stream
     - dropped, DROPPED counted (and APRI_DROPPED on the a-priori stream), no job faulted
   * - early TLAST, missing TLAST, beat of the next job
     - job faulted (8, 9, 11) and closed, accepted elements still come out
   * - unit started while the tenant-ready bit is low
     - beat dropped and counted, job faulted (10) and closed
   * - front-end record with a bad order or diagonal
     - job faulted (12) and closed on the beat that carries the fault
   * - budget exhausted
     - search stops, TUSER exhausted set, EXHAUSTED counted
   * - unmapped AXI4-Lite address
     - SLVERR; a read returns 0

Measurement conditions
----------------------

The targets are measured under these conditions. Uncorrelated Rayleigh channels with unit-variance
entries, 64 receive ports and sigma^2 = 10^(-SNR/10) per port are used throughout.

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
   * - throughput, utilization, isolation
     - 4 layers, 64-QAM, 20 dB, budget 128, G = 64, L = 8, K = 15, clip 64, threshold 8
   * - accuracy, unlimited budget
     - budget 2^20 - 1, L = 16, K = 16, 20,000 elements each of 4-layer 16-QAM and 2-layer 256-QAM
       at 10, 15 and 20 dB with clip 64, and at 0 dB (16-QAM) and 5 dB (256-QAM) with clip 127
   * - accuracy, default budget
     - 4-layer 16-QAM, 15 dB, budget 128, L = 8, K = 15
   * - extrinsic accuracy, flagged jobs
     - budget 2^20 - 1, L = 16, K = 16, clip 127, 20,000 elements each of 4-layer 16-QAM at 0 dB and
       2-layer 256-QAM at 5 dB, a-priori LLRs from the consistent Gaussian model below at a mutual
       information of 0.5 per bit, the same bytes to the block and to the reference
   * - throughput and isolation, flagged jobs
     - the throughput condition, with the a-priori LLRs of one decoding pass of the tenant's LDPC
       decoder (throughput) or stored a-priori units sent at full rate (the hog of the isolation run,
       whose jobs have budget 2^20 - 1, 32 elements each)
   * - soft-input pass on the link
     - 4-layer 64-QAM at -3.75 dB, budget 2^20 - 1, L = 16, K = 16, clip 64, rate-1/2 code of 512
       bits, the first pass unflagged and the second flagged with the decoder's extrinsic bytes of
       the first pass, block errors counted after each

A tenant's weighted share in a window is its weight over the sum of the weights of the tenants
backlogged in the window, times the engine cycles charged to those tenants. The isolation target
holds every other tenant to 95 % of that share, and its latency reference is the same load with
tenant 0 enabled and submitting no job.

The consistent Gaussian model draws, for a coded bit c, ``La = mu (1 - 2c) + w`` in natural log
units, with w Gaussian of variance 2 mu and ``mu = sigma_A^2 / 2``, ``sigma_A = 2.0435``, for which
the mutual information between La and c is 0.5. The byte is 4 La rounded to the nearest integer,
ties away from zero, and saturated to [-128, 127].

L and K of the throughput condition were fixed from the bit-exact model before any RTL measurement,
so that the mean node count lies between 60 and 100. At this condition every LLR clips, so the count
is the same for every element: 16 nodes for the list phase plus 2d + 1 for each selected bit at
depth d, whatever L is. At 4 layers the rotation delivers at most 96 M elements per second and the load bus
128 M, or 76.8 M for flagged elements, which take 5 cycles of the bus each. Engine utilization of 85 % therefore needs at least 0.85 x 6.144 G / 96 M = 55 nodes per
element in the array build, and 48 M elements per second at that utilization allows at most 108.
K = 15 (91 nodes) lies inside both bounds.

.. list-table:: Mean nodes per element at the throughput condition, any L from 1 to 16
   :header-rows: 1

   * - K
     - 0
     - 2
     - 4
     - 6
     - 8
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - nodes
     - 16
     - 18
     - 22
     - 28
     - 38
     - 50
     - 57
     - 64
     - 73
     - 82
     - 91
     - 102
