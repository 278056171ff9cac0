Spinetail-MIMO test plan
========================

Both builds are verified at the top level by a C++ Verilator harness that drives the ports the way a
driver and its sources would, and checks every LLR byte, TUSER flag, register read and interrupt
against the bit-exact transaction-level model in ``dv/model``. The model and the tests are written
from the interface specification. The engine, the QR, the egress and the register block also have
testbenches of their own, and so do the QR lanes, the pivot unit and the rotation MAC, at their
package and their reduced lane counts. A floating-point model with exhaustive max-log search sets
the accuracy bounds.
Assertions sit in checker modules bound to the units and are on in every harness build, so an
assertion failure fails the test that caused it.

Tests are listed in ``dv/tests/array.list`` and ``dv/tests/reduced.list``, one per line. Each uses
its own name as the seed, except the two runs of the command given in the requirements, which keep
its seed of 11, and the reset runs ``top_reset_random_qr_flush``, ``top_reduced_reset_random_row_request``
and the two ``_own_job`` runs, whose seeds are named after what they showed, and the two
``_long_search`` runs, which keep the seed of the sweep run that found the case (see Seed sweeps).
A line that repeats its test under a second set of initial values names that second set with a seed
of its own (see Initial values).
``make test VARIANT=array`` and ``make test VARIANT=reduced`` run them. Each result line gives the
wall-clock seconds of the line and its CPU seconds, user and system time of the line and every
process it started, which are also left in ``build/tests/<name>.seconds`` and
``build/tests/<name>.cpu``.
Every top-level test in the array list has a counterpart in the reduced list with the prefix
``top_reduced_``, except ``top_chan_ahead``, ``top_chan_far_ahead``, ``top_antenna_next_overrun``,
``top_channel_next_overrun``, the nine ``top_wrap_lookup`` runs and the three ``top_frontend_share``
runs, which need the antenna or channel stream and the QR and rotation of the array build.
``top_reduced_format``, ``top_reduced_record_last``, ``top_reduced_cut_record``,
``top_reduced_cut_slots_full``, ``top_reduced_cut_last_credit``,
``top_reduced_frontend_next_overrun`` and ``top_reduced_weak_center_directed`` have no array
counterpart, because the array build has no front-end stream.

Features
--------

Each row names the part of the interface specification that the tests check and the tests that
check it. The model predicts the output in every row, so a test passes only when every element
leaves exactly once, in order, and bit-exact.

.. list-table:: Tests of the specified behaviour
   :header-rows: 1
   :widths: 34 22 44

   * - Feature
     - Specification section
     - Tests
   * - register reset values, widths, read-only writes, unmapped addresses
     - Register map
     - ``top_csr``, ``unit_spt_regs``
   * - detection of every QAM order at 4 layers, 256-QAM at 2 layers
     - Tree search
     - ``top_qam_qpsk``, ``top_qam_16``, ``top_qam_64``, ``top_qam_256``
   * - layer counts 1 to 8 and every QAM order at 8 layers
     - Tree search
     - ``top_layers_sweep``, ``top_qam_sweep_8``
   * - list sizes 1 to 16 and sparse-bit counts 0 to 16
     - Tree search
     - ``top_list_sweep``, ``top_sparse_sweep``
   * - child order on weak layers, where the center lies past the end symbols, and the ML leaf
       against an exhaustive minimum of the tree metric
     - Level constants, Tree search
     - ``top_weak_layer_center``, ``top_weak_layer_center_signs``, ``model_selftest``
   * - sorted regularized QR and rotation
     - Sorted regularized QR (array build)
     - every array test, ``unit_spt_qrd``
   * - arithmetic of the QR lanes, the pivot unit and the rotation MAC at the package lane counts
       and at the reduced counts of their layout
     - Numeric conventions, Sorted regularized QR (array build)
     - ``unit_spt_qrd_lanes``, ``unit_spt_qrd_pivot``, ``unit_spt_rot_mac``
   * - weighted engine shares between tenants
     - Engine-cycle accounting and scheduling
     - ``top_tenants_weights``, ``top_tenants_two``
   * - aggregate throughput and engine utilization
     - Measurement conditions
     - ``top_throughput``, ``top_requirements_run``
   * - aggregate throughput of a lone tenant
     - Measurement conditions
     - ``top_lone_tenant``
   * - throughput and isolation with flagged jobs, and a soft-input pass on the link
     - Measurement conditions
     - ``top_link_apri_throughput``, ``top_link_apri_isolation``, ``top_link_soft``
   * - isolation from a hogging, stalled tenant, with the hog at the run's budget and at the largest
       budget
     - Measurement conditions
     - ``top_isolation_budget``, ``top_requirements_hog_isolation``, ``top_isolation``,
       ``top_requirements_hog``
   * - a tenant's reorder buffer full behind its stalled output while the others run
     - Engine-cycle accounting and scheduling
     - ``top_isolation_budget``, ``top_requirements_hog_isolation``
   * - all R slots of a tenant in use while it can hold no context, then its quota restored
     - Engine-cycle accounting and scheduling
     - ``top_limits_slots``
   * - elements of four output beats (8 layers of 256-QAM) beside other tenants, under TREADY
       backpressure
     - Output stream
     - ``top_limits_long``
   * - shares after a tenant's large-budget elements, without lending, and with 4 and 8 layers
       side by side in the engines and the front end
     - Engine-cycle accounting and scheduling
     - ``top_charge_spent``, ``top_no_lending``, ``top_mixed_layers``, ``top_frontend_share``,
       ``top_frontend_share_rotation``, ``top_frontend_share_qr``
   * - output backpressure, global and per tenant, and each pick against the ready bit of its cycle
     - Output stream
     - ``top_backpressure``, ``top_ready_toggle``
   * - channel stream a job ahead of the antenna stream
     - Input streams
     - ``top_chan_ahead``
   * - channel stream as far ahead of the antenna stream as its ready bit allows, over 40 short jobs
       of four tenants, and the jobs it holds ahead against the bound of the table of channel counts
     - Input streams
     - ``top_chan_far_ahead``
   * - vector room held until the read, with reads of a 1-layer tenant's full queue delayed behind
       8-layer elements on the load bus while its writer waits
     - Input streams
     - ``top_vector_credit``, ``top_vector_credit_small_quota``, ``top_read_held``
   * - clip level changed between jobs, taken from the submit snapshot
     - Jobs
     - ``top_clip_change``
   * - global reset in mid-traffic, and an access and a beat in the first cycle after it
     - Clock and reset
     - ``top_global_reset``
   * - tenant reset in mid-traffic while the others run, then reconfiguration
     - Tenant reset
     - ``top_tenant_reset``
   * - an a-priori beat in the first cycle after a global reset and after a tenant reset
     - Clock and reset, Tenant reset
     - ``top_apri_reset_end``
   * - an antenna, channel or front-end beat in the first cycle after a global reset and after a
       tenant reset
     - Clock and reset, Tenant reset
     - ``top_antenna_reset_end``, ``top_channel_reset_end``, ``top_reduced_frontend_reset_end``
   * - 48 tenant resets timed against the tenant's output, released from a stall a few cycles
       before the write, with 2-beat and 4-beat elements and TREADY held or random; the run must
       see a first beat in the first cycle of the reset, an element held by TREADY, an element half
       sent and a reset with none of the tenant's beats on the port
     - Tenant reset, Output stream
     - ``top_reset_window``
   * - tenant reset mid-job while three others run, then a new weight, quota, clip level, threshold
       and budget cap, judged by the model, the engine share against the new weight and CTX_HELD
       against the new quota
     - Tenant reset, Engine-cycle accounting and scheduling
     - ``top_tenant_reconfig``, ``top_tenant_reconfig_large_quota``
   * - contexts held against CTX_QUOTA, with idle enabled tenants and with a pool of disabled
       tenants' contexts, read from CTX_HELD during the run
     - Engine-cycle accounting and scheduling, Register map
     - ``top_no_lending``, ``top_lending``
   * - tenant resets one at a time at random cycles under random jobs and output backpressure, with
       the tenant's elements in the front end, the store, the engines, the reorder buffer, the output
       FIFO and on the port with TREADY low, each followed by new settings or the old ones and a new
       job, and a global reset in the same run
     - Tenant reset, Clock and reset
     - ``top_reset_random_small``, ``top_reset_random_wide``, ``top_reset_random_long``,
       ``top_reset_random_qr_flush``, ``top_reset_random_own_job``

Corner cases
------------

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 56 44

   * - Case
     - Tests
   * - two identical channel columns, a rank-one and an all-zero channel
     - ``top_corner``, ``top_corner_mixed``
   * - an all-zero received vector, and received vectors on decision boundaries (ties)
     - ``top_corner``, ``top_corner_mixed``
   * - the smallest and largest noise variance
     - ``top_corner``
   * - mixed QAM orders within one tree
     - ``top_qam_mixed``, ``top_corner_mixed``
   * - an element with an unlimited budget that searches for more than 50,000 cycles while nothing
       moves on any stream
     - ``top_corner_mixed_long_search``
   * - budget exhausted in the list phase
     - ``top_budget_list``
   * - budget exhausted mid counter-hypothesis search
     - ``top_budget_rts``
   * - an element of a tenant held on the output by TREADY while the tenant is reset
     - ``top_refusals``, ``top_reset_window``

Errors
------

.. list-table:: Error tests
   :header-rows: 1
   :widths: 56 44

   * - Error
     - Tests
   * - malformed descriptor, codes 1 to 7, with and without beats sent for it
     - ``top_malformed``, ``top_malformed_8``
   * - early TLAST (code 8), inside a unit and on a unit boundary
     - ``top_early_last``, ``top_early_last_boundary``
   * - missing TLAST (code 9)
     - ``top_late_last``
   * - overrun (code 10), also with a job no larger than the antenna buffer
     - ``top_overrun``, ``top_overrun_small_job``
   * - beat of the next job (code 11)
     - ``top_cut``
   * - beat of the next job cutting an open front-end group while the ready bit is high, with every R
       slot of the tenant in use, or with one vector credit left before the last vector of the group
       (code 11, never 10)
     - ``top_reduced_cut_slots_full``, ``top_reduced_cut_last_credit``
   * - front-end record with a bad order or diagonal (code 12)
     - ``top_reduced_format``
   * - beat with an unknown tag
     - ``top_wrong_tag``
   * - a-priori stream of a flagged 8-layer job closed short by TLAST (code 8)
     - ``top_apri_short_close``
   * - beat of the next job on the a-priori stream that is an overrun or carries TLAST, closing both
       jobs (codes 11 and 10, or 11 and 8)
     - ``top_apri_next_overrun``
   * - the same on the antenna and channel streams and on the front-end stream
     - ``top_antenna_next_overrun``, ``top_channel_next_overrun``, ``top_reduced_frontend_next_overrun``
   * - submit to a full queue, a disabled tenant and a tenant in reset
     - ``top_refusals``

Tests by build
--------------

Each row is a feature or target of the requirements, or a rule of the interface specification, with
the top-level tests that check it in each build. A test is named only where it asserts the feature
against the bit-exact model, the floating-point model or a bound of its own. Every top-level test
except ``top_csr`` compares each element, TUSER flag, completion and counter with the model, and the
checker assertion ``a_share_bound`` is on in all of them, so a row that rests on that alone says
"every test". Tests in ``dv/tests/known_issues.list`` are marked (known issue).

.. list-table:: Top-level tests by build
   :header-rows: 1
   :widths: 40 30 30

   * - Feature
     - Array build
     - Reduced build
   * - register reset values, field widths, write rules, SLVERR on unmapped addresses
     - ``top_csr``
     - ``top_reduced_csr``
   * - address bits 1:0 ignored
     - ``top_register_rules``
     - ``top_reduced_register_rules``
   * - per-tenant counters read at the end against the model
     - every test
     - every test
   * - every counter cleared by a write after traffic has set it
     - ``top_register_rules``
     - ``top_reduced_register_rules``
   * - overlapping reads and writes in every order of AW, W and AR, with BREADY and RREADY held, and
       the order in which they are served
     - ``top_axil_overlap``
     - ``top_reduced_axil_overlap``
   * - collisions within one cycle (an event and a clearing write of its counter or IRQ_STATUS bit, a
       fault and a pop of a full log, the end of a tenant reset and a write of its registers)
     - ``top_collisions``
     - ``top_reduced_collisions``
   * - counters during a tenant reset and right after it, with the tenant's input settled and in
       flight
     - ``top_reset_counters``, ``top_reset_counters_inflight``
     - ``top_reduced_reset_counters``, ``top_reduced_reset_counters_inflight``
   * - fault log order, its 16 entries, popping, and the lost flag kept over a tenant reset and
       cleared by a global reset
     - ``top_fault_log``
     - ``top_reduced_fault_log``
   * - IRQ_STATUS cleared by writing 1, ``irq`` masked by IRQ_ENABLE
     - ``top_fault_log``
     - ``top_reduced_fault_log``
   * - CLIP, RTS_THR and BUDGET_CAP taken from the submit snapshot
     - ``top_clip_change``
     - ``top_reduced_clip_change``
   * - descriptor queue of 64 jobs, submit to a full queue refused
     - ``top_refusals``
     - ``top_reduced_refusals``
   * - descriptor validation (codes 1 to 7), a malformed job faulting only itself
     - ``top_malformed``, ``top_malformed_8``
     - ``top_reduced_malformed``, ``top_reduced_malformed_8``
   * - job tags past 255 and queue slots reused, with 300 jobs of one tenant
     - ``top_tag_wrap``
     - ``top_reduced_tag_wrap``
   * - per-tenant input buffers and the rule of every tenant-ready bit
     - every test, ``top_ready_bits``, ``top_overrun``, ``top_backpressure``
     - every test, ``top_reduced_ready_bits``, ``top_reduced_overrun``, ``top_reduced_backpressure``
   * - vector room held until the load reads it
     - ``top_vector_credit`` (known issue), ``top_vector_credit_small_quota``
     - ``top_reduced_vector_credit``, ``top_reduced_vector_credit_small_quota`` (known issue)
   * - a read at the store's longest wait of 9 cycles with the writer out of credit
     - ``top_read_held``
     - ``top_reduced_read_held``
   * - sorted regularized QR and rotation, bit-exact
     - every test
     - none, because the reduced build has neither unit
   * - QR cycle bounds (200 at 64 x 4, 640 at 64 x 8) and rotation interval
     - none at the top level (``unit_spt_qrd`` and ``unit_spt_rot``)
     - none, because the reduced build has neither unit
   * - channel stream a job ahead of the antenna stream
     - ``top_chan_ahead``
     - none, because the reduced build has no channel stream
   * - channel stream as far ahead as its ready bit allows, at most seven jobs closed on the channel
       stream and open on the antenna stream
     - ``top_chan_far_ahead``
     - none, because the reduced build has no channel stream
   * - front-end time divided by weight between a 4-layer and an 8-layer tenant, and between two
       4-layer tenants of weights 2 and 1
     - ``top_frontend_share`` (known issue), ``top_frontend_share_rotation``,
       ``top_frontend_share_qr``
     - none, because the reduced build has no front end
   * - front-end record format (code 12)
     - none, because the array build has no front-end stream
     - ``top_reduced_format``
   * - TLAST on the last R row of a record (code 8), and on a beat that also has a format fault
       (code 12)
     - none, because the array build has no front-end stream
     - ``top_reduced_record_last``
   * - R slots of a tenant all in use, then released
     - ``top_limits_slots``
     - ``top_reduced_limits_slots``
   * - weighted engine shares at unequal weights
     - ``top_tenants_weights``, ``top_tenants_two``
     - ``top_reduced_tenants_weights``, ``top_reduced_tenants_two``
   * - shares at a QUANTUM of 64
     - ``top_quantum``
     - ``top_reduced_quantum``
   * - charge as nodes are spent, across a tenant's budget switch from 65,536 to 128
     - ``top_charge_spent``
     - ``top_reduced_charge_spent``
   * - shares of an 8-layer and a 4-layer tenant side by side in the engines
     - ``top_mixed_layers``
     - ``top_reduced_mixed_layers``
   * - a stalled tenant stops issuing once its 256 reorder entries are taken
     - ``top_isolation_budget``, ``top_requirements_hog_isolation``
     - ``top_reduced_isolation_budget``, ``top_reduced_requirements_hog_isolation``
   * - context quotas, the lendable pool and LEND_LIMIT
     - ``top_lending``, ``top_no_lending``
     - ``top_reduced_lending``, ``top_reduced_no_lending``
   * - CTX_QUOTA enforced, and values above 128 stored as written and acting as 128
     - ``top_quota_cap``
     - ``top_reduced_quota_cap``
   * - tree search at 1 to 8 layers and every QAM order
     - ``top_layers_sweep``, ``top_qam_qpsk``, ``top_qam_16``, ``top_qam_64``, ``top_qam_256``,
       ``top_qam_sweep_8``
     - the same with ``top_reduced_``
   * - one node expansion a cycle in each engine over its eight contexts (utilization)
     - ``top_throughput``
     - ``top_reduced_throughput``
   * - list sizes 1 to 16
     - ``top_list_sweep``
     - ``top_reduced_list_sweep``
   * - repeated-tree search with K from 0 to 16, and the threshold
     - ``top_sparse_sweep``, ``top_clip_change``
     - ``top_reduced_sparse_sweep``, ``top_reduced_clip_change``
   * - LLR scaling, clipping and bit order of each layer
     - every test, ``top_qam_mixed``
     - every test, ``top_reduced_qam_mixed``
   * - output flow control per tenant and by TREADY, a stalled tenant blocking no other
     - ``top_backpressure``, ``top_isolation``
     - ``top_reduced_backpressure``, ``top_reduced_isolation``
   * - an element chosen only in a cycle in which its tenant's ready bit is high, with the bits
       toggling every few cycles
     - ``top_ready_toggle``
     - ``top_reduced_ready_toggle``
   * - elements of four output beats
     - ``top_limits_long``
     - ``top_reduced_limits_long``
   * - throughput target, 48 M elements/s at 85 % utilization
     - ``top_throughput``
     - ``top_reduced_throughput``
   * - accuracy target at the unlimited budget, 1,024 elements at each unclipped condition (the
       20,000 of the target are run as described under Accuracy)
     - ``top_accuracy_16qam``, ``top_accuracy_256qam``
     - ``top_reduced_accuracy_16qam``, ``top_reduced_accuracy_256qam``
   * - accuracy target at the default budget (hard decisions against exhaustive ML), 2,048 elements
     - ``top_accuracy_default_budget``
     - ``top_reduced_accuracy_default_budget``
   * - isolation target, share and latency beside a stalled hog
     - ``top_isolation``, ``top_requirements_hog_isolation``
     - ``top_reduced_isolation``, ``top_reduced_requirements_hog_isolation``
   * - a link from coded blocks to decoded blocks, the RTL's block errors at most 10 % plus two above
       the floating-point detector's at 4-layer 16-QAM and the unlimited budget
     - ``top_link``
     - ``top_reduced_link``
   * - throughput target driven from the link, the LDPC decoders the only output back-pressure
     - ``top_link_throughput``
     - ``top_reduced_link_throughput``
   * - isolation target driven from the link, the hog's output stalled by its decoder
     - ``top_link_isolation``
     - ``top_reduced_link_isolation``
   * - a second, soft-input pass on the link, with the decoder's extrinsic LLRs as a-priori LLRs,
       leaving fewer block errors than the first
     - ``top_link_soft``
     - ``top_reduced_link_soft``
   * - throughput target with every job flagged, its a-priori LLRs from a decoding pass of the link
     - ``top_link_apri_throughput``
     - ``top_reduced_link_apri_throughput``
   * - isolation target beside a stalled hog with flagged jobs, which holds its context quota and
       spends node expansions in every window
     - ``top_link_apri_isolation``
     - ``top_reduced_link_apri_isolation``
   * - rate of a lone tenant (no target in the requirements)
     - ``top_lone_tenant``
     - ``top_reduced_lone_tenant``
   * - nothing pruned under the radius, and an exhausted budget flagged
     - every test, ``top_accuracy_16qam``, ``top_accuracy_256qam``, ``top_budget_list``,
       ``top_budget_rts``
     - every test, ``top_reduced_accuracy_16qam``, ``top_reduced_accuracy_256qam``,
       ``top_reduced_budget_list``, ``top_reduced_budget_rts``
   * - ML leaf on weak layers, LLR signs against an exhaustive minimum of the tree metric
     - ``top_weak_layer_center``, ``top_weak_layer_center_signs``
     - ``top_reduced_weak_layer_center``, ``top_reduced_weak_layer_center_signs``,
       ``top_reduced_weak_center_directed``
   * - LLR sign equal to the ML bit and magnitude at most the clip
     - every test, the three ``top_accuracy_`` tests (clip), ``top_accuracy_default_budget`` (signs)
     - every test, the three ``top_reduced_accuracy_`` tests (clip),
       ``top_reduced_accuracy_default_budget`` (signs)
   * - every element out exactly once and in order, and the share bound
     - every test
     - every test
   * - two identical channel columns
     - ``top_corner``, ``top_corner_mixed``
     - ``top_reduced_corner``, ``top_reduced_corner_mixed``
   * - an all-zero received vector and ties on decision boundaries
     - ``top_corner``, ``top_corner_mixed``
     - ``top_reduced_corner``, ``top_reduced_corner_mixed``
   * - budget exhausted mid counter-hypothesis search
     - ``top_budget_rts``
     - ``top_reduced_budget_rts``
   * - mixed QAM orders within one tree
     - ``top_qam_mixed``, ``top_corner_mixed``
     - ``top_reduced_qam_mixed``, ``top_reduced_corner_mixed``
   * - an element with an unlimited budget that searches for more than 50,000 cycles while nothing
       moves on any stream
     - ``top_corner_mixed_long_search``
     - ``top_reduced_corner_mixed_long_search``
   * - one tenant reset and reconfigured mid-job while three others run
     - ``top_tenant_reconfig`` (known issue), ``top_tenant_reconfig_large_quota``
     - ``top_reduced_tenant_reconfig`` (known issue), ``top_reduced_tenant_reconfig_large_quota``
   * - early TLAST, missing TLAST and a beat of the next job (codes 8, 9 and 11)
     - ``top_early_last``, ``top_early_last_boundary``, ``top_late_last``, ``top_cut``
     - the same with ``top_reduced_``, and ``top_reduced_cut_record``, which cuts a job
       inside a group record
   * - a beat of the next job cutting an open front-end group while the ready bit is high, with every
       R slot of the tenant in use or one vector credit left before the last vector of the group
     - none, because the array build has no front-end stream
     - ``top_reduced_cut_slots_full``, ``top_reduced_cut_last_credit``
   * - overrun (code 10) and a beat with an unknown tag
     - ``top_overrun``, ``top_overrun_small_job``, ``top_wrong_tag``
     - ``top_reduced_overrun``, ``top_reduced_overrun_small_job``, ``top_reduced_wrong_tag``
   * - both streams faulting one job, the first fault giving the code
     - ``top_fault_order``
     - none, because the reduced build has one input stream
   * - both streams faulting one job in the same cycle (the antenna stream wins)
     - none, because the harness cannot place the two faults in one cycle
     - none, because the reduced build has one input stream
   * - a beat of the next job that carries an early TLAST, closing both jobs
     - ``top_cut_close`` (96 elements), ``top_cut_close_48``
     - ``top_reduced_cut_close``
   * - a beat of the next job that is itself an overrun
     - ``top_apri_next_overrun``, ``top_antenna_next_overrun``, ``top_channel_next_overrun``
     - ``top_reduced_apri_next_overrun``, ``top_reduced_frontend_next_overrun``
   * - beats that each close two jobs (a cut and an early TLAST or overrun) in consecutive cycles,
       5 and 32 in a row for one tenant, and four tenants doing it at once under load
     - ``top_double_close_apri``, ``top_double_close_antenna``, ``top_double_close_channel``, each
       with a ``_64`` run, ``top_double_close_load``, ``top_double_close_load_apri``
     - ``top_reduced_double_close_fe``, ``top_reduced_double_close_apri``, each with a ``_64`` run,
       ``top_reduced_double_close_load``, ``top_reduced_double_close_load_apri``
   * - one job held open on some streams while the others close the 63 jobs after it, so that the
       youngest takes the other queue slot of the held job's pair
     - ``top_wrap_record_antenna_*``, ``top_wrap_record_channel_*``,
       ``top_wrap_record_antenna_channel_*``, ``top_wrap_record_apri_*``
     - ``top_reduced_wrap_record_fe_*``, ``top_reduced_wrap_record_apri_*``
   * - an antenna element that looks up its job's channel count after the channel stream has closed
       the 63 jobs after it, past an odd or even number of malformed jobs
     - ``top_wrap_lookup_*``
     - none, because the reduced build has no antenna buffer
   * - a job's first beat 8 cycles after its SUBMIT write is answered, with no job before it and
       after a close from 2 cycles before that answer to the cycle before the beat
     - ``top_first_beat_at_8``
     - ``top_reduced_first_beat_at_8``
   * - a job's first beat in the cycle after the close of the job before it, with short jobs
       submitted ahead
     - ``top_short_jobs_close``, ``top_short_jobs_close_apri``, ``top_short_jobs_random``,
       ``top_short_jobs_random_apri``
     - ``top_reduced_short_jobs_close_apri``, ``top_reduced_short_jobs_random_apri``
   * - four tenants closing short jobs on one stream in consecutive cycles while their windows and
       lists of upcoming jobs drain and refill
     - ``top_short_jobs_four_tenants``, ``top_short_jobs_four_tenants_apri``
     - ``top_reduced_short_jobs_four_tenants``, ``top_reduced_short_jobs_four_tenants_apri``
   * - a flagged job's first a-priori beat 5 cycles after the close of the job before it and 9
       cycles after its own SUBMIT write is answered
     - ``top_apri_close_next``
     - ``top_reduced_apri_close_next``
   * - a flagged job's record header 0 to 4 cycles after the front-end close of a job that ran in
       discard mode
     - none, because the array build has no front-end stream
     - ``top_reduced_fe_close_next``
   * - a tag that comes back after 255 malformed jobs
     - ``top_tag_wrap_malformed``, ``top_tag_wrap_malformed_apri``
     - ``top_reduced_tag_wrap_malformed``, ``top_reduced_tag_wrap_malformed_apri``
   * - submit to a full queue, a disabled tenant and a tenant in reset
     - ``top_refusals``
     - ``top_reduced_refusals``
   * - every output port the same in every cycle after reset under a second set of initial values
     - ``top_bringup``, ``top_qam_mixed``, ``top_apri_random``, ``top_tenant_reset``,
       ``top_tenant_reconfig_large_quota``, ``top_chan_far_ahead``
     - ``top_reduced_bringup``, ``top_reduced_qam_mixed``, ``top_reduced_apri_random``,
       ``top_reduced_tenant_reset``, ``top_reduced_tenant_reconfig_large_quota``
   * - global reset in mid-traffic, outputs held in reset, an access and a beat in the first cycle
       after it
     - ``top_global_reset``
     - ``top_reduced_global_reset``
   * - tenant reset in mid-traffic within 2,048 cycles, registers back to their reset values, a
       write right after it
     - ``top_tenant_reset``
     - ``top_reduced_tenant_reset``
   * - tenant reset with an element of the tenant held on the output by TREADY
     - ``top_refusals``
     - ``top_reduced_refusals``
   * - a second TENANT_RST write while the reset is in progress has no effect
     - ``top_reset_repeat``
     - ``top_reduced_reset_repeat``
   * - a flagged job cut by the next job's beat (code 11) on each of its streams, then good flagged
       jobs
     - ``top_apri_cut``
     - ``top_reduced_apri_cut``
   * - early TLAST, missing TLAST, overrun and a beat with another tag on each stream of a flagged
       job, then good flagged jobs
     - ``top_apri_early_last``, ``top_apri_late_last``, ``top_apri_overrun``, ``top_apri_wrong_tag``
     - the same with ``top_reduced_``
   * - flagged and unflagged jobs mixed, the a-priori stream a whole job ahead, and a-priori beats
       with an unflagged job's tag dropped without a fault
     - ``top_apri_mixed``
     - ``top_reduced_apri_mixed``
   * - a-priori bytes of large magnitude and either sign, and uniform ones, at clip levels from 1 to
       127, every byte within the clip
     - ``top_apri_large``
     - ``top_reduced_apri_large``
   * - a flagged job with all-zero a-priori bytes gives the bytes of the same job unflagged
     - ``top_apri_zero``
     - ``top_reduced_apri_zero``
   * - a tenant reset while the tenant holds 21 a-priori units, one of them partial, stale a-priori
       beats after it, and new flagged and unflagged jobs
     - ``top_apri_reset``
     - ``top_reduced_apri_reset``
   * - DESC_FLAGS, APRI_IN and APRI_DROPPED reset values and width, counting, and a clearing write
       against the beat it counts
     - ``top_apri_registers``
     - ``top_reduced_apri_registers``
   * - random flagged jobs of mixed QAM orders on four tenants, uniform a-priori bytes, output
       backpressure
     - ``top_apri_random``
     - ``top_reduced_apri_random``
   * - flagged and unflagged 8-layer jobs of 256-QAM and of mixed QAM orders per layer, so that the
       load takes two a-priori words, under output backpressure, one tenant sending each flagged
       job's a-priori units in full before its other streams
     - ``top_apri_wide``
     - ``top_reduced_apri_wide``
   * - flagged and unflagged jobs in a random mix at small budgets, searches stopped in the list
       phase and in the constrained searches, with the exhausted flag
     - ``top_apri_budget_mix``
     - ``top_reduced_apri_budget_mix``
   * - a-priori beats with TKEEP at random and noise in the bytes past B
     - ``top_apri_keep``
     - ``top_reduced_apri_keep``
   * - a vector read at the store's longest wait of 10 cycles, behind a flagged 8-layer load
     - ``top_apri_read_held``
     - ``top_reduced_apri_read_held``
   * - an a-priori beat of the disabled tenant in the first cycle after ``rst_n`` is released and in
       the first cycle after a tenant reset ends, dropped and counted, with flagged jobs of the
       tenant before and after the reset and the other tenants' jobs in flight
     - ``top_apri_reset_end``
     - ``top_reduced_apri_reset_end``
   * - the same beats on the antenna and channel streams (array build) and on the front-end stream
       (reduced build), dropped and counted in DROPPED and not in APRI_DROPPED or ELEMS_IN
     - ``top_antenna_reset_end``, ``top_channel_reset_end``
     - ``top_reduced_frontend_reset_end``
   * - flagged 8-layer jobs closed short by TLAST on the a-priori stream (code 8) after 0 to 96 of
       128 units, on a unit boundary, inside a unit and on a first beat, with the units or the
       elements first, the elements from A on discarded, and a good flagged job after each
     - ``top_apri_short_close``
     - ``top_reduced_apri_short_close``
   * - a beat of the next flagged job on the a-priori stream while the current one is open, an
       overrun with the buffer full, with and without a partial unit (codes 11 and 10), and taken
       with TLAST while there is room (codes 11 and 8)
     - ``top_apri_next_overrun``
     - ``top_reduced_apri_next_overrun``
   * - extrinsic accuracy target of flagged jobs, 1,024 elements at each condition
     - ``top_accuracy_apri_16qam``, ``top_accuracy_apri_256qam``
     - ``top_reduced_accuracy_apri_16qam``, ``top_reduced_accuracy_apri_256qam``

Accuracy
--------

The accuracy targets are measured against ``dv/float``, which computes the exhaustive max-log LLRs
and the exhaustive ML decision of each element in double precision from the channel and sample codes
that the detector receives. ``accuracy.py compare`` counts the LLR codes within 1 LSB of the float
codes, the elements whose hard bits equal ML and the elements flagged as exhausted, and exits with
status 1 when a bound is missed. A missing or unparsable case or results file, a results file whose
count differs from the case file, and a case file without elements also fail it.

.. list-table:: Accuracy runs
   :header-rows: 1
   :widths: 24 16 36 24

   * - Test
     - Detector
     - Elements
     - Bounds
   * - ``make accuracy``
     - bit-exact model
     - 20,000 per condition, every accuracy condition of the measurement table in the interface
       specification
     - 99 % of LLRs within 1 LSB and no exhausted element at the unlimited budget, and 99.5 % of
       hard decisions equal to ML at budget 128
   * - ``accuracy_model``
     - bit-exact model
     - the first 4,000 elements of each draw of ``make accuracy``
     - the same
   * - ``top_accuracy_16qam``
     - array build
     - 1,024 of 4-layer 16-QAM at 0 dB, clip 127, four tenants
     - 99 % of LLRs within 1 LSB, none exhausted
   * - ``top_accuracy_256qam``
     - array build
     - 1,024 of 2-layer 256-QAM at 5 dB, clip 127, four tenants
     - the same
   * - ``top_reduced_accuracy_16qam``, ``top_reduced_accuracy_256qam``
     - reduced build
     - as the two rows above
     - the same
   * - ``top_accuracy_default_budget``, ``top_reduced_accuracy_default_budget``
     - each build
     - 2,048 of 4-layer 16-QAM at 15 dB, budget 128, L = 8, K = 15, clip 64, four tenants
     - 99.5 % of hard decisions, read from the LLR signs, equal to ML
   * - ``top_accuracy_apri_16qam``, ``top_accuracy_apri_256qam`` and their ``top_reduced_``
       counterparts
     - each build
     - 1,024 flagged elements at each condition of the extrinsic accuracy target, a-priori bytes
       from the consistent Gaussian model at a mutual information of 0.5, four tenants
     - 99 % of extrinsic LLRs within 1 LSB of the float extrinsic, none exhausted

``accuracy_model`` runs in the first phase of the array list, beside the builds, and took 97 s there
on a loaded 8-core machine. The unlimited-budget top-level runs of each build use budget 2^20 - 1,
L = 16 and K = 16 at the unclipped conditions of the target, because at 10 dB and above most LLRs of
these constellations reach the clip. The harness test ``accuracy`` with ``--dump=PREFIX`` writes the
job records, channel codes and sample codes that it drove to ``PREFIX.cases`` and the LLR bytes and
exhausted flag of every element, as it left the block, to ``PREFIX.res``. The test fails unless
every element of every job came out whole, and the harness still compares every byte with the
bit-exact model. The list line then runs ``compare`` on the two files and removes them only when
both checks pass. The file names carry the shell's process number, so the same line run by
``make coverage`` at the same time writes files of its own. The node count and the ML bits of an
element are not visible at the ports, so the results file has ``-`` in both fields and ``compare``
reads the hard decision from the LLR signs. A code of 0 then reads as bit 0, which is why
``ml_match`` of the unlimited-budget runs is below the model's and why they set no bound on it. At
15 dB nearly every LLR of the default-budget runs reaches the clip, and a code of 0 can only lower
``ml_match``, so those runs hold the bound of the target. ``make accuracy`` runs the model on its
own QR, so it does not cover the reduced build, whose R and rotated vectors arrive as 16-bit stream
codes. The reduced build was therefore also run at 20,000 elements for every condition of the
target, by hand with the list lines of ``top_reduced_accuracy_16qam`` and
``top_reduced_accuracy_default_budget`` at ``--elems=1000 --jobs=5`` and the condition's layers, QAM
order, SNR and clip, and the README gives the result.

Weak layers
-----------

On a weak layer e[k] is small against rd[k]^2, so the center of the child order lies past the end
symbols. The weak-layer tests check there that the ML leaf is the minimum of the tree metric over
every symbol vector. The reference is an exhaustive enumeration of the integer metric of the
specification, from the element's level constants and rotated vector, written apart from the
model's search. An element flagged as exhausted is not judged, and neither is one whose minimum is
tied.

.. list-table:: Weak-layer tests
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Elements
     - Checks
   * - ``model_selftest``
     - 300 elements of 2-layer 64-QAM at 30 dB over a Rayleigh channel scaled by 0.003, 300 of
       2-layer 16- and 64-QAM at 10 to 30 dB over channel codes in -2 to 2, budget 2^20 - 1,
       L = K = 16, and the directed element below
     - lambda_ML and the ML bits equal the exhaustive minimum and its argument
   * - ``top_weak_layer_center``, ``top_reduced_weak_layer_center``
     - six jobs of six elements, 2 layers, 16- and 64-QAM in turn, SNR from 10 to 30 dB in equal
       steps, channel codes in -2 to 2, budget 2^20 - 1, L = K = 16 (the reduced build gets the
       records that the model's QR forms from the same codes)
     - every byte and TUSER against the model, and every nonzero byte's sign against the
       exhaustive ML bit
   * - ``top_weak_layer_center_signs``, ``top_reduced_weak_layer_center_signs``
     - as above with 64-QAM only, SNR from 20 to 35 dB and channel codes in -8 to 8
     - the same
   * - ``top_reduced_weak_center_directed``
     - one element of one 64-QAM layer, noise variance and regularization 4194, order 0,
       R[0][0] = 80, vector (-32, 32), budget 2^20 - 1, L = K = 16, clip 64, threshold 8
     - the bytes against the model, the exhaustive minimum of 23,914 at -7 + 7j (bits 0x3d), and
       the signs against those bits

At codes in -2 to 2 most LLRs of these runs are 0 or 1 LSB, so a missed ML leaf changes bytes that
the model comparison sees but seldom a sign. With codes in -8 to 8 at 64-QAM a missed leaf turns a
nonzero sign in about a quarter of the elements, so the ``_signs`` runs check the search
independently of the model.

In the directed element rd = 198 and e = 214, and the center at the imaginary part is 7.4 symbols.
The model gives the bytes -4 4 -1 -1 0 0. The counter-hypotheses of b4 and b5 lie 1,200 above
lambda_ML, under half an LSB, so bytes 4 and 5 are zero, and a zero byte carries no sign.

Link front end
--------------

The link runs take their antenna and channel streams from ``LinkSource`` in ``dv/harness``. It maps
one job's coded bits to QAM on the data subcarriers of OFDM symbols that also carry pilots, passes
each layer's signal through a tap channel to the 64 receive ports, adds noise, and demodulates every
port with a fixed-point FFT model. The data subcarriers of the FFT output are the antenna stream, and
a pilot estimator forms the channel stream, one matrix per group of G elements in the format of
``Generator::make``. The descriptor sets the layer count, the QAM order of each layer and G. The link
profile sets the SNR and whether the channel is the rank-deficient one of ``--hog``.

OFDM symbols
~~~~~~~~~~~~

.. list-table:: Numerology
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - FFT size N
     - 2,048
   * - Cyclic prefix
     - 144 samples
   * - Used subcarriers
     - 1,200, 600 on each side of DC, DC empty
   * - Pilot subcarriers
     - every fourth used subcarrier from the lowest, 300 a symbol
   * - Data subcarriers
     - the other 900, one element each
   * - Channel taps
     - delays 0, 1, 2, 3, 4 and 6 samples, power falling 5 dB a sample, unit total power
   * - Noise
     - complex white Gaussian, variance 10^(-SNR/10) a time sample

Pilot p (0 to 299) carries layer p mod n of an n-layer job, with amplitude sqrt(n), and the other
layers are silent on it. A pilot subcarrier therefore carries the power of a data subcarrier. The
pilot symbol is QPSK, taken from a fixed hash of the symbol and pilot index, so the estimator knows
it without a table.

Element e sits in symbol floor(e/900). Its position within the symbol's data subcarriers counts
upward in frequency in even symbols and downward in odd ones. Consecutive elements therefore move
along frequency, and a group that runs into the next symbol stays at the same band edge.

Channel
~~~~~~~

Each port and layer gets its own taps, drawn as independent complex Gaussians with the power of the
profile, once a job. The channel is constant over a job's symbols and changes along frequency, with
an RMS delay spread of 0.79 samples. Every entry of the frequency response has unit average power,
as in ``Generator::make``. The taps act on the time-domain samples of each layer, including the tail
of the symbol before. The cyclic prefix is longer than the last tap, so every subcarrier k of the
FFT output sees exactly H(k) = sum of h_t exp(-j 2 pi k d_t / N). In the rank-deficient case every
layer of a port shares the taps of layer 0, so all columns of H are equal, and the SNR is the
profile's or 0 dB, whichever is lower.

Scaling
~~~~~~~

Data symbols have unit average energy and the inverse transform of the transmitter is unitary, so a
subcarrier at the FFT output carries the signal and the noise at the levels stated above. The time
samples are quantized at 2^17 / sqrt(2048) = 2,896.3 codes per unit, rounded half away from zero and
saturated to 16 bits. The FFT divides by 2^6 at its output, so its codes are 2^11 per unit, the scale
of the antenna stream. The descriptor's noise code is ``noise_code()`` at the SNR in force, with no
correction.

.. list-table:: Headroom at 8 layers, per component
   :header-rows: 1
   :widths: 30 25 25 20

   * - Point
     - RMS
     - Full scale
     - Headroom
   * - Time samples
     - 1.53 (4,434 codes)
     - 32,767 codes
     - 17.4 dB
   * - FFT output
     - 2.0 (4,096 codes)
     - 32,767 codes
     - 18.1 dB

FFT model
~~~~~~~~~

The FFT is radix-2 decimation in time, with its input in bit-reversed order and no scaling between
stages. Its words grow to at most 16 + log2 N + 1 bits, 28 bits at 2,048 points. Each twiddle
W^k = exp(-j 2 pi k / N), k < N/2, is held as two 18-bit signed integers, cos and sin times 2^16,
rounded half away from zero, so W^0 is exactly 65,536. A butterfly forms t = b W / 2^16, each
component of the complex product rounded once, half away from zero, and then a + t and a - t. Each
output component is divided by 2^S, rounded half away from zero and saturated to 16 bits. The link
runs it at N = 2,048 and S = 6.

``test_link_fft`` compares the model with a direct DFT in long double, divided by 2^S and held to the
16-bit range. It runs the unitary sizes N = 16, 64, 256 and 1,024 with S = log2(N)/2, and the link's
N = 2,048 with S = 6, each over the input classes below. Every random class runs at least 4,096
output components.

.. list-table:: FFT input classes
   :header-rows: 1
   :widths: 30 70

   * - Class
     - Input
   * - full-scale random
     - uniform codes over the whole 16-bit range
   * - full-scale tone
     - a tone of amplitude 32,767 at a random bin
   * - alternating
     - (32767, -32768) and (-32768, 32767) in turn, all power at N/2
   * - full-scale impulse
     - (-32768, 32767) at a random sample
   * - link level
     - Gaussian codes of 4,434 RMS a component, the 8-layer time samples
   * - near zero
     - uniform codes from -2 to 2
   * - zero
     - all zero

The bounds come from an error model of the stated arithmetic. Let R be the number of twiddle
products other than by 1 or -j on the path to one output, T the sum over the stages of the fraction
of such twiddles, and P the mean square of the exact output per component. Product rounding, output
rounding and twiddle rounding then give an error variance per component of
R / (12 4^S) + 1/12 + T 2^-34 P / 6. A class fails when any of these holds:

- its RMS error exceeds 1.2 times the square root of that variance;
- any component of a transform errs by more than 1.5 codes plus the square root of the whole twiddle
  error energy of that transform, 2N T 2^-34 P / 6;
- its mean error exceeds 0.05 codes in magnitude;
- its count of saturated components is below the count whose exact value lies beyond the 16-bit
  range by more than the component bound, or above the count within that bound of it.

At N = 2,048, the link-level class measured an RMS error of 0.302 codes against a bound of 0.362,
and a largest error of 0.811 codes against 3.264 (``make link-models``). The test was also run
against copies of the model with one fault each, which were not kept: one twiddle conjugated, every
twiddle taken one index late, the sign of the sine flipped, twiddles scaled by 2^15, products
truncated, the output truncated, the output rounded half up, one twiddle 8 LSB off, every twiddle
other than 1 1 LSB off, saturation moved beyond the 16-bit range, and one stage dropping an LSB. Each
failed the test. A single twiddle 1 LSB off passed, because its error lies within the rounding of
the twiddles themselves.

Channel estimator
~~~~~~~~~~~~~~~~~

The estimator works on the FFT output codes. On each pilot it forms the least-squares estimate of
its layer on every port, the received value times the conjugate pilot symbol over sqrt(n). Each
element takes, for every layer, the estimate of that layer's nearest pilot in its own symbol, the
lower subcarrier on a tie. A group's estimate is the mean of these over its elements, quantized to
the channel stream's codes (value times 2^11, rounded half away from zero and saturated) and sent
column by column.

Chain test
~~~~~~~~~~

``test_link_chain`` drives ``LinkSource`` and checks its output without the RTL. Its detector is
zero forcing on the returned codes, followed by the nearest point of each layer's constellation,
and it counts a symbol error when the label differs from the bits sent. The figures below are from
``make link-models``.

.. list-table:: Chain checks
   :header-rows: 1
   :widths: 44 32 24

   * - Check
     - Bound
     - Measured
   * - codes with the same seed, and with another seed
     - equal, and different
     - both hold
   * - noise at the FFT output, received minus true H x, 4 layers at 20 dB
     - within 10 % of 0.01
     - 0.01003
   * - signal power a port, 4 layers
     - within 15 % of 4
     - 3.891
   * - true channel about its group mean, G = 64
     - 0.001 to 0.05
     - 0.0046 (-23.3 dB)
   * - estimate about the group's mean true channel at 20 dB
     - at most 0.003
     - 0.00044 (-33.5 dB)
   * - estimate about each element's true channel at 20 dB
     - at most the channel's variation about its group mean plus 0.003
     - 0.0051 (-23.0 dB)
   * - saturated codes, 8-layer 256-QAM at 20 dB, 9,000 elements
     - none
     - none, peak sample code 20,487
   * - 4-layer mixed QPSK to 256-QAM at 30 dB, G = 32
     - symbol error rate at most 0.001
     - 0
   * - rank-deficient profile at 10 dB
     - runs at 0 dB, equal true columns, mean estimated column correlation at least 0.9
     - 0.949
   * - Rayleigh at 0 dB
     - mean estimated column correlation at most 0.3
     - 0.135

.. list-table:: Symbol error rate, 4-layer 16-QAM, G = 64, 4,500 elements
   :header-rows: 1
   :widths: 20 40 40

   * - SNR
     - From the estimate
     - From the true channel
   * - -10 dB
     - 0.538
     - 0.334
   * - -5 dB
     - 0.135
     - 0.061
   * - 0 dB
     - 0.0030
     - 0.00044
   * - 5, 10 and 20 dB
     - 0
     - 0

The sweep fails unless the rate at -10 dB is at least 0.01, each step of SNR lowers a nonzero rate,
and the rate at 20 dB is at most 0.001. One estimate serves a whole group, so the channel's change
across the group is an error floor that noise does not hide at high SNR. At 30 dB in groups of 64,
the mixed job of the table above measured a symbol error rate of 0.0051 from the estimate and 0 from
the true channel. The test prints that figure and sets no bound on it.

Link runs
---------

The link runs drive both builds from coded blocks. Each tenant has a ``LinkSource`` of its own and an
LDPC decoder model that takes the tenant's elements from the output stream and decodes them. Every
element is still compared with the bit-exact model, so a link run passes only when every LLR byte is
the one the model predicts and the run's own bounds below also hold.

LDPC codes
~~~~~~~~~~

The project defines two quasi-cyclic codes. ``dv/link/ldpc_base.py`` draws their base matrices from
fixed seeds and writes them to ``dv/harness/ldpc_base.inc``, which is committed with it. A base entry
s of 0 or more is the identity of size Z shifted cyclically by s, so check row r of the block joins
bit (r + s) mod Z of its block column, and an entry of -1 is a zero block.

.. list-table:: Codes
   :header-rows: 1
   :widths: 12 8 14 10 10 10 36

   * - Code
     - Z
     - Base matrix
     - n
     - k
     - Rate
     - Degrees of the information columns
   * - short
     - 32
     - 8 x 16
     - 512
     - 256
     - 1/2
     - two of 6, six of 3
   * - long
     - 64
     - 8 x 32
     - 2,048
     - 1,536
     - 3/4
     - six of 4, eighteen of 3

The last eight base columns are the parity part. The first of them has shifts 1, 0 and 1 at base
rows 0, 4 and 7, and parity column j (1 to 7) has the identity at rows j - 1 and j. The sum of all
block rows therefore gives the first parity block, and the others follow row by row, so the encoder is
systematic with the information bits first. The generator places each information column on the rows
that have the fewest entries so far, draws its shifts at random and draws again whenever the column
would close a 4-cycle.

A block's n coded bits follow one another through a job's elements in LLR byte order (layer 0 b0
first), element after element, and a block may cross channel groups. The bits after the last whole
block of a job are random filler that no decoder reads. The runs use jobs of 256 elements, which hold
exactly 8 short blocks at 4-layer 16-QAM and 12 at 4-layer 64-QAM, so they carry no filler.

Decoder model
~~~~~~~~~~~~~

The decoder is layered normalized min-sum on the output's LLR bytes (positive favours bit 0, one LSB
is 0.25 nat). A layer is one base row, and its Z check rows are processed in order.

.. list-table:: Decoder arithmetic
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - posterior of a bit
     - starts at the LLR byte, signed and saturated to plus or minus 511
   * - variable-to-check message
     - posterior minus the row's previous message to that bit (0 in the first iteration), saturated
       to plus or minus 127
   * - check-to-variable message
     - the product of the signs of the row's other inputs, times (3m + 2) >> 2, where m is the least
       magnitude among the other inputs
   * - new posterior
     - variable-to-check message plus the new check-to-variable message, saturated to plus or minus 511

A zero input counts as positive, and of two equal least magnitudes the first is the least and the
second supplies m for it. After each iteration the hard decisions (a negative posterior is bit 1) are
tested against every check, and the decoder stops when all of them hold or after 20 iterations
(``--decoder-iterations``). A block is in error when any of its decoded information bits differs from
the bits sent.

For a second, soft-input pass the decoder also gives each bit an extrinsic byte, its final posterior
minus the LLR byte it was given, saturated to -128 to 127. Both are in the output's scale, so the
difference needs no rounding, and the byte goes unchanged to the a-priori stream as the bit's a-priori
LLR. Bits of the filler after the last whole block get 0. Because a variable-to-check message is held
to 127, no posterior exceeds 222 in magnitude, and a byte saturates only where the input byte is
small or of the other sign.

The floating-point decoder in ``dv/harness/link_float.cpp`` runs the same schedule and stopping rule
in double, with no saturation, and scales m by exactly 0.75. Truncating (3m >> 2) instead of rounding
cost the 8-bit decoder about 35 % more block errors than double at 2 dB in the decoder test, which
is why the product is rounded.

Each decoder takes its tenant's elements at ``--decoder-rate`` elements a cycle, 0.05 unless set
(19.2 M elements/s at 384 MHz). It gains that much credit every cycle, up to two elements, holds its
``llr_tenant_ready`` bit high while the credit covers a whole element, and spends one element of
credit for each element that leaves. A stalled decoder holds the bit low, and ``--hog`` stalls the
decoder of its tenant. TREADY stays high in the link runs, so the decoders are the only output
back-pressure. A block is decoded as soon as its last element has left, in no simulated time. The
decoded throughput is the information bits of the blocks decoded over the cycles from the decoder's
first element to its last decoded block.

Floating-point detector
~~~~~~~~~~~~~~~~~~~~~~~

The floating-point detector in ``dv/harness/link_float.cpp`` reads the codes of the job as the harness
sends them: the group's channel estimate and the element's received samples (codes over 2^11) and the
descriptor's noise code (over 2^22). It evaluates ||y - Hs||^2 in double for every hypothesis, and a
bit's max-log LLR is the least metric with the bit at 1 minus the least with the bit at 0, over the
noise variance. The LLRs are quantized as the output quantizes them, 0.25 nat a step rounded half away
from zero, clipped at the tenant's CLIP and negated for bit 1, and they go through the same 8-bit
decoder as the RTL's bytes, so the two block error counts differ only by the detector. In the reduced
build the block receives R and rotated vectors that the front-end model makes from the same codes. The
detector runs only where an element has at most 2^16 hypotheses (4-layer 16-QAM, 2-layer 256-QAM).
Elsewhere the run prints ``-`` in its columns, and no bound rests on it.

Decoder test
~~~~~~~~~~~~

``link_ldpc`` runs ``make link-ldpc``, which first fails when the committed table differs from the
generator's output and then runs ``dv/link/test_ldpc.cpp`` without the RTL. The test checks:

- n and k of each code, that every bit is in some check, that 200 random codewords of each code
  satisfy every check and begin with their information bits, and that one flipped bit breaks a check;
- 200,000 random rows of 2 to 25 inputs from -127 to 127 through the 8-bit row update and the one in
  double, every message within half an LSB of double and of the same sign;
- BPSK over AWGN, with the same quantized LLRs (clip 64) given to the 8-bit decoder and to the one in
  double: at every point the 8-bit decoder's block errors are at most 10 % plus two above double's,
  double's block error rate lies from 1 % to 50 % at one point at least, and at the highest point
  there is no block error and the mean iteration count is below a quarter of the limit;
- every extrinsic byte of these blocks is the posterior less the input byte, saturated, and at every
  point with at most 10 % block errors the extrinsic bytes carry more mutual information about the
  bits than the input bytes do;
- an error-free block decodes in one iteration, its extrinsic bytes have the bits' signs and
  magnitudes of at least 96 (111 for a bit in three checks or more) and reach both ends of the byte,
  and LLRs of noise alone run to the limit without satisfying the checks.

.. list-table:: Block errors of the decoder test (``make link-ldpc``)
   :header-rows: 1
   :widths: 14 14 14 18 18 22

   * - Code
     - Eb/N0
     - Blocks
     - 8-bit decoder
     - Double
     - Mean iterations (8-bit)
   * - short
     - 1 dB
     - 2,000
     - 1,198
     - 1,230
     - 15.95
   * - short
     - 2 dB
     - 2,000
     - 121
     - 124
     - 6.35
   * - short
     - 3 and 4 dB
     - 2,000 each
     - 0
     - 0
     - 3.10 and 2.17
   * - long
     - 2.5 dB
     - 500
     - 130
     - 134
     - 11.51
   * - long
     - 3 dB
     - 500
     - 3
     - 4
     - 4.87
   * - long
     - 3.5 and 4.5 dB
     - 500 each
     - 0
     - 0
     - 3.15 and 2.01

The extrinsic bytes of the 8-bit decoder carried 0.955 bits of mutual information a bit at 2 dB
(short code), against 0.643 for its input bytes, and 0.990 against 0.843 at 3 dB (long code).

Runs
~~~~

Every link run has four tenants of weight 1, G = 64 and clip 64. The throughput runs use the long code
and the others the short one. The SNR is
the link source's, per time sample at each receive port. -7.75 dB was chosen because the floating-point
detector's block error rate there was 17 % over 256 blocks of the source alone, in the middle of the
1 % to 30 % that the comparison needs. Each run prints, per tenant, the blocks sent and decoded, the
block errors from the RTL's LLRs and from the floating-point detector, the mean iterations and the
decoded throughput, beside the harness's table with the LLR mismatches against the model.

.. list-table:: Link runs
   :header-rows: 1
   :widths: 22 34 14 30

   * - Test
     - Condition
     - Elements
     - Bound
   * - ``top_link``, ``top_reduced_link``
     - 4-layer 16-QAM, -7.75 dB, budget 2^20 - 1, L = 16, K = 16, then the same blocks at budget 128
     - 1,024 (32 blocks), twice
     - each tenant's block errors from the RTL at most 1.1 times the floating-point detector's plus
       two, the floating-point rate over all tenants from 1 % to 30 %, every block decoded; the rate
       at budget 128 is printed beside the first and not bounded
   * - ``link_bler``, ``link_reduced_bler`` (``make link``)
     - the same
     - 16,384 (512 blocks), twice
     - the same
   * - ``top_link_throughput``, ``top_reduced_link_throughput``
     - 4-layer 64-QAM, 20 dB, budget 128, L = 8, K = 15, all tenants backlogged
     - 4,096
     - at least 48 M elements/s, measured as in ``top_throughput``, and every block (12 long blocks a
       tenant) decoded
   * - ``top_link_isolation``, ``top_reduced_link_isolation``
     - the throughput condition for tenants 1 to 3, four jobs each, and tenant 0 hogging with jobs of
       128 elements on the rank-deficient channel at 0 dB, its decoder stalled
     - 3,072 beside the hog, and the same with the hog idle
     - at least 0.95 of the weighted share in every 10,000-cycle window, latency at most 1.10 times
       the hog-idle run, every other tenant's blocks decoded, no hog element out before its reset
   * - ``link_isolation``, ``link_reduced_isolation`` (``make link``)
     - as above with 24 jobs a tenant
     - 18,432 beside the hog, and the same with the hog idle
     - the same over 100,000-cycle windows, and the hog's reorder buffer full through at least half
       of them

.. list-table:: Link results
   :header-rows: 1
   :widths: 28 36 36

   * - Test
     - Array build
     - Reduced build
   * - ``top_link``, block errors of 32 from the RTL and from the floating-point detector
     - 2 and 2 (6.3 %), and 29 at budget 128
     - 8 and 8 (25.0 %), and 31 at budget 128
   * - ``link_bler`` (``make link``), block errors of 512 from the RTL and from the floating-point
       detector
     - 69 and 69 (13.5 %), each tenant equal, and 461 (90.0 %) at budget 128
     - 59 and 59 (11.5 %), each tenant within one block, and 445 (86.9 %) at budget 128
   * - ``top_link_throughput``
     - 60.3 M elements/s, 88.9 % engine utilization
     - 59.9 M elements/s, 88.8 %
   * - ``top_link_isolation``, worst share against the weighted share, latency ratios
     - 1.193 in 8 windows, 0.981 to 0.998
     - 1.147 in 9 windows, 1.007 to 1.021
   * - ``link_isolation`` (``make link``)
     - 1.333 in 24 windows, 0.975 to 0.991, reorder buffer full in 24 of 24
     - 1.333 in 25 windows, 0.993 to 1.000, reorder buffer full in 25 of 25

The RTL and the floating-point detector gave the same block errors for every tenant of both
``top_link`` runs, and in the reduced build's ``link_bler`` one tenant had one more and another one
fewer. Each ``link_bler`` run took about 20 minutes of CPU time. At budget 128 the same blocks give far more, and the bound would fail them, because
every element at this SNR spends the whole budget (all 256 elements of each tenant are flagged as
exhausted).

The CI runs are kept to a few thousand elements. ``top_link`` therefore judges 32 blocks and the CI
isolation runs 10,000-cycle windows, while ``make link`` runs the target's windows and 512 blocks in
each build. It runs ``dv/tests/link.list`` through the same script as ``make test``, with a time
limit of two hours a line.

Soft-input runs
~~~~~~~~~~~~~~~

A soft-input run sends each job twice. The first pass is unflagged, and each block is decoded as it
leaves, which gives its extrinsic bytes (see Decoder model). The second pass submits the same
descriptor with DESC_FLAGS[0] set, sends the same channel estimates and samples (array build) or
records and vectors (reduced build) again, and sends each element's extrinsic bytes as its a-priori
unit. Its output bytes are the detector's extrinsic LLRs, and a decoder that starts afresh decodes
them, as an iterative receiver would. Every byte of both passes is compared with the bit-exact model.
Each run prints how many a-priori bytes carry the sign of the bit sent, and for each tenant the block
errors of both passes with the blocks that the second pass corrected and broke.

.. list-table:: Soft-input runs
   :header-rows: 1
   :widths: 22 34 14 30

   * - Test
     - Condition
     - Elements
     - Bound
   * - ``link_soft``, ``link_reduced_soft`` (``make link``)
     - 4-layer 64-QAM, -3.75 dB, budget 2^20 - 1, L = 16, K = 16, four jobs of 256 elements (12 short
       blocks each) a tenant
     - 4,096 (192 blocks), twice
     - the first pass's block error rate over all tenants from 10 % to 50 %, fewer block errors in
       the second pass than in the first, every block decoded in both passes
   * - ``top_link_soft``, ``top_reduced_link_soft``
     - 2-layer 64-QAM, -4.75 dB, budget 2^20 - 1, L = 16, K = 16, two jobs of 256 elements (6 short
       blocks each) a tenant
     - 2,048 (48 blocks), twice
     - the same
   * - ``top_link_apri_throughput``, ``top_reduced_link_apri_throughput``
     - the throughput condition with the long code, four jobs of 256 elements a tenant, the second
       pass flagged
     - 4,096, twice
     - at least 48 M elements/s in each pass, measured as in ``top_throughput`` over the pass's own
       output, and every block decoded
   * - ``top_link_apri_isolation``, ``top_reduced_link_apri_isolation``
     - as ``top_link_isolation``, with the hog's two jobs of 32 elements flagged, at budget
       2^20 - 1, and their a-priori bytes drawn once from the consistent Gaussian model of the
       measurement conditions against the hog's coded bits and sent as fast as ``apri_tenant_ready``
       allows
     - 3,072 beside the hog, and the same with the hog idle
     - the bounds of ``top_link_isolation``, and in every window the hog spends node expansions and
       every read of its CTX_HELD, one every 1,000 cycles, returns its quota of 32
   * - ``link_apri_isolation``, ``link_reduced_apri_isolation`` (``make link``)
     - as above with 24 jobs a tenant
     - 18,432 beside the hog, and the same with the hog idle
     - the same over 100,000-cycle windows

.. list-table:: Soft-input results
   :header-rows: 1
   :widths: 28 36 36

   * - Test
     - Array build
     - Reduced build
   * - ``link_soft`` (``make link``), block errors of 192 in the first and second pass
     - 47 (24.5 %) and 8 (4.2 %), 39 blocks corrected and none broken
     - 52 (27.1 %) and 11 (5.7 %), 41 corrected and none broken
   * - ``top_link_soft``, block errors of 48 in the first and second pass
     - 13 and 11, 3 corrected and 1 broken
     - 14 and 11, 4 corrected and 1 broken
   * - ``top_link_apri_throughput``, second pass
     - 60.0 M elements/s, 88.3 % engine utilization, mean 90.4 nodes
     - 59.5 M elements/s, 88.1 %, mean 90.9 nodes
   * - ``top_link_apri_throughput``, first pass
     - 59.9 M elements/s, 88.7 %
     - 59.9 M elements/s, 88.6 %
   * - ``link_apri_isolation`` (``make link``), worst share, latency ratios, the hog's least node
       expansions in a window
     - 1.000 in 27 windows, 1.006 to 1.014, 382,819, CTX_HELD 32 in every read
     - 1.000 in 29 windows, 1.024 to 1.030, 381,970, CTX_HELD 32 in every read
   * - ``top_link_apri_isolation``, the same at 10,000-cycle windows
     - 1.012 in 8 windows, 0.987 to 0.999, 35,898
     - 0.998 in 9 windows, 1.021 to 1.033, 37,804

At 4-layer 16-QAM a soft pass corrects few blocks. A run of the bit-exact model on the same link
source, which was not kept, lowered the block errors from 248 to 196 of 1,024 at -8 dB. At 64-QAM the
a-priori LLRs of two bits of a real dimension sharpen the third, and beside three other layers the
same model run lowered them from 122 to 25 of 384 at -3.75 dB, where the first pass lies near the
middle of the 10 % to 50 % band. An element there needs about 9,400 nodes in the first pass and
5,200 in the second, so ``make link`` runs this condition and 48 blocks of it took 374 s in the array
build. The CI runs use 2 layers, where an element needs about 400 nodes and the gain is smaller (169
to 115 of 576 blocks at -4.75 dB in the model run). Each ``link_soft`` run took about 19 minutes.

At the throughput condition every block decodes in its first iteration, so every a-priori byte of
the second pass has the sign of the bit sent (37.5 % of them saturated), and every LLR still reaches
the clip. The flagged element therefore costs its one more load word (an overhead of 28 against 27)
and the same 91 nodes.

The hog of the soft-input isolation runs gets the largest budget. At budget 128 the stalled hog
fills its 256 reorder entries within a few thousand cycles and then holds no context, so the windows
would judge an idle hog. Its 64 elements are twice its context quota, so it has an element to issue
whenever one of its searches ends. At budget 128 a soft pass also does harm: in the model run at
4-layer 64-QAM and 0 dB with L = 8 and K = 15 the second pass had 137 block errors of 768 against 44
in the first, because an element that exhausts its budget returns LE = C in the direction of an ML
leaf that the a-priori LLRs themselves favoured.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/checkers/spt_core_cover.sv``, bound into
``spt_core``. A point in an engine counts the events of all sixteen engines. A point is hit when the
two builds together hit it at least once. The layer count classes are 1 to 4 layers and 5 to 8
layers, the two classes of rotation cost.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Event
   * - ``c_qpsk_small`` to ``c_qam256_small``
     - an element with 1 to 4 layers, one of which has that QAM order, is loaded into an engine
   * - ``c_qpsk_large`` to ``c_qam256_large``
     - as above with 5 to 8 layers
   * - ``c_qam_mixed``
     - an element with two or more QAM orders is loaded
   * - ``c_layers_1``, ``c_layers_8``
     - an element with 1 or 8 layers is loaded
   * - ``c_list_1``, ``c_list_16``
     - an element with list size 1 or 16 is loaded
   * - ``c_sparse_0``, ``c_sparse_16``
     - an element with K of 0 or 16 is loaded
   * - ``c_exhausted_list``
     - the budget runs out during the list phase
   * - ``c_exhausted_rts``
     - the budget runs out during a constrained search
   * - ``c_list_replace_worst``
     - a leaf enters a full list and replaces its worst entry
   * - ``c_radius_shrink_list``
     - an insertion lowers the search radius in the list phase
   * - ``c_radius_shrink_rts``
     - a leaf lowers the radius of a constrained search
   * - ``c_four_tenants_active``
     - every tenant holds an engine context in the same cycle
   * - ``c_tenant_reset_others_run``
     - a tenant in reset still holds contexts while another tenant holds contexts
   * - ``c_lent_context``
     - an element issues to a tenant that already holds its CTX_QUOTA
   * - ``c_output_tready_low``
     - TVALID is high and TREADY low on the LLR stream
   * - ``c_output_tenant_stall``
     - the next element of a tenant is complete while its tenant-ready input is low
   * - ``c_output_four_beats``
     - the fourth and last beat of an element is taken on the LLR stream
   * - ``c_output_fifo_full``
     - the beat FIFO of the output stream holds its two beats
   * - ``c_r_slots_full``
     - a tenant has all eight of its R slots in use
   * - ``c_reorder_full``
     - a tenant has all 256 of its reorder entries in use
   * - ``c_fault_elems`` to ``c_fault_format``
     - a job takes each fault code from 1 to 12
   * - ``c_refused_queue_full``
     - a submit to an enabled tenant finds 64 jobs in its queue

Tenant-ready bits
-----------------

The harness predicts every input tenant-ready bit (``ant_tenant_ready`` and ``chan_tenant_ready`` of
the array build, ``fe_tenant_ready`` of the reduced build, ``apri_tenant_ready`` of both) in every cycle of every top-level test, from
a model of the rule in the interface specification (Input streams, Tenant-ready bits). The first
cycle in which a bit on the port differs fails the test with the cycle, tenant, stream, and the
expected and seen values. The model takes what a source sees at the ports: every input beat with its
tenant, tag and TLAST (and the record header order and R diagonals on the front-end stream),
TENANT_EN and TENANT_RST writes from the first cycle of their BVALID, the end of a tenant reset from a
TENANT_RST read that returns 0, and ``rst_n``. It classifies the beats against the submits that the
job model accepts. The release events come from ``spt_ready_probe``, a harness module bound into
spt_ingress that hands the ports named in the specification to the model in every cycle. The job
model judges an overrun by the model's bit, not by the bit on the port. ``--ready-cases`` prints how
many tenant cycles each case of the rule decided and how often each event of the rule was seen. A
run in which the probe never reported fails. The first cycle after power-up is not compared, because
the ready flops can still hold their random start value before the first clock edge, as the harness
allows for every output in reset. The netlist run of ``make netsim`` has no probe and
passes ``--ready-bits=off``, because the RTL run of that target checks the bits and its replay
compares the netlist's bits with them.

The checkers bound into the ingress take the ready flop only as the premise of the beat handling
that the specification judges by the bit of the beat's cycle, or check the flop against the buffer
state, so none of them supplies an expected value of a bit.

``top_ready_bits`` and ``top_reduced_ready_bits`` drive the input streams themselves, for tenant 0
beside an enabled idle tenant 1, and fail when a case of the rule is never reached. In the array
build the elements of a job wait in the antenna buffer while its matrices are held back, and its
matrices wait in the channel buffer once the QR holds all four of the tenant's Q buffers for
elements that have not come. A job that fills a buffer has 56 elements in seven groups, one matrix
more than the channel buffer and the Q buffers hold, so the overrun step sends its beat on both
streams. Each of the two streams then runs these steps:

- the buffer filled one unit short, a first beat with another tag (the first one-cycle case), the
  last unit (the arriving-beat term), and the room given back as the other stream lets the units go;
- TLAST on a first beat one unit short of full;
- a partial unit in a full buffer cut by the next job's first beat, which is an overrun (the second
  one-cycle case);
- a cut whose beat carries TLAST, and a cut that starts a unit of the next job;
- an overrun of a full buffer;
- the tenant disabled in mid-unit, with a beat dropped while it is disabled;
- a tenant reset in mid-unit, a beat in its first cycle, and the register accesses of the first
  cycles after it ends.

In the reduced build the tenant cannot issue (CTX_QUOTA and LEND_LIMIT 0), so the store gives back
no place and no slot until a step lets the tenant issue again. The steps spend every credit with a
group of 64 vectors, stop a group of 96 one credit short of its next vector, take every R slot with
eight one-vector jobs, cut an open group after its record is done (a release entry) and while the
record is pending (a cancelled record), cut a record in its row phase, and send a header with TLAST,
a header with another tag, an overrun header, a disable in the row phase and a tenant reset in the
vector phase.

The older check stays as well: in every cycle the bits of a disabled tenant, and of a tenant from the
first cycle of its reset (the cycle in which BVALID of the TENANT_RST write is first high), must be
low. ``top_reset_counters`` also requires the bit to be high in the cycle before, so that the check
of the first cycle is not empty. A TENANT_EN write acts from the first cycle in which its BVALID is
high, so while BREADY holds that response back the harness takes the written mask as the enables.
Taking them from the B handshake instead would flag ready bits that the block raised correctly, as
in ``top_reduced_limits_long``, whose random BREADY holds the first TENANT_EN response for two
cycles.

On the output side the harness checks every element against the ready bit of its tenant in the cycle
in which the block chose it. That is the cycle before the element's first beat is on the port, so a
first beat after a cycle in which ``llr_tenant_ready`` of its TDEST was low fails the test, whatever
the bit is in the cycle of the beat. ``top_ready_toggle`` and ``top_reduced_ready_toggle`` drive the
four bits with periods of 2, 3, 5 and 7 cycles, so that a pick made against the bit of the wrong
cycle finds it low.

Flagged jobs
------------

A job is flagged when the harness stages DESC_FLAGS[0] before its submit, and its a-priori units then
come from a source of their own for each tenant. The source sends a unit only while
``apri_tenant_ready`` of its tenant is high, needs nothing from the other streams, and can be held at
a job or a unit, cut, or given an early or missing TLAST or an overrun, like the other sources. Its
TKEEP follows the output's rule. The bytes are drawn per job from the seeded generator: the
consistent Gaussian model of the measurement conditions from the element's transmitted bits (the
default), all zero, uniform over -128 to 127, or magnitudes of 96 to 128 with a random sign
(``--apri``). The job model takes the units from the beats as they are sent, limits the accepted
count by the complete units, and gives each element its unit through the numeric model's element
API, so every byte of a flagged element is compared with the model as any other.

The ready model counts the units of each tenant, a partial one included, against the 32 of the
buffer. A beat changes the count from the next cycle, and a unit leaves it on the
``ing_apri_release_o`` pulse that ``spt_ready_probe`` brings out. In the reduced build the front-end
bit of a flagged job that is open on the a-priori stream also waits in the vector phase for a unit
that no vector has used yet. When such a job has closed short on the a-priori stream, the model
leaves the group of its first vector without a unit open and takes the job's later beats unparsed
until a TLAST or a cut.

The error tests (``top_apri_cut``, ``top_apri_early_last``, ``top_apri_late_last``,
``top_apri_overrun``, ``top_apri_wrong_tag``) run 96-element 4-layer 64-QAM jobs of G = 32, so an
a-priori unit is two beats and a cut or TLAST in the middle of the job falls inside a unit and inside
a group. For each stream of the build, the a-priori stream first, a flagged job with the fault is
followed by two good flagged jobs, while a second tenant runs flagged and unflagged jobs. Beside the
model's prediction of every element, each test requires the fault code, and where it follows from
the beat of the fault, the accepted count: the complete units before the fault on the a-priori
stream (49 for an early TLAST, 48 for a cut), the elements or vectors before it on the others, and 32
for an overrun of the a-priori or antenna buffer. The good jobs must deliver all their elements.

``top_apri_mixed`` submits twelve jobs per tenant, flagged and unflagged in a pattern with at most
two unflagged jobs in a row, of 16 elements so that two flagged jobs fit in the a-priori buffer. The
element stream of each job waits until the next flagged job has closed on the a-priori stream, and
the test fails unless that happened for at least three jobs of each tenant. A malformed flagged job
(L = 0) among them has all its beats sent, and they must be dropped and counted on every stream, as
must two a-priori beats with the tag of a queued unflagged job, without a fault of any other job.

``top_apri_zero`` sends each job twice with the same samples, once flagged with zero a-priori bytes
and once unflagged, and compares the two outputs byte by byte. ``top_apri_large`` changes CLIP and
RTS_THR between flagged jobs with large and uniform a-priori bytes, at 0 dB with the unlimited
budget and L = K = 16 so that no element is cut short, and requires every byte within the job's
clip, and bytes at the clip, inside it, and against the sign of the a-priori value.
``top_apri_reset`` holds the victim's element stream, lets 20 a-priori units in and the first beat of
the 21st, resets the tenant, replays three beats of the old tag and runs new jobs, with the accesses
of the first cycles after the reset that every tenant reset of the harness makes.

``top_apri_registers`` checks the reset values of DESC_FLAGS, APRI_IN and APRI_DROPPED, the width of
DESC_FLAGS, beats dropped while the tenant is disabled and beats with an unflagged job's tag, and
then sweeps a dropped beat and a taken beat across a clearing write of APRI_DROPPED and of APRI_IN
from 10 cycles before to 10 cycles after it. The outcome must change once, and a beat in the cycle
before the first BVALID of the write or later must be counted, because the write takes effect at
the edge that raises BVALID. No collision checker marks these counters, so the same-cycle trial is
not identified as such. DROPPED must count every dropped beat of the sweep once.

``top_apri_wide`` runs four tenants of 8-layer jobs of 32 elements, a third of them unflagged,
with every layer at 256-QAM or with the orders 256, 16, 64 and 4 rotated over the layers. A job of
32 units of 256-QAM fills the a-priori buffer. Tenant 1 holds its antenna and channel streams (its
front-end stream in the reduced build) until each flagged job has closed on the a-priori stream, and
the test fails unless at least two jobs ran that way. Random TREADY and a stall pattern on tenant 2
hold the output. ``top_apri_budget_mix`` draws per job whether it is flagged, the a-priori model,
a budget from 40 to 80 and K from 8 to 16, at 4-layer 16-QAM with L = 2, and fails unless both kinds
of job ran and some elements, not all, were exhausted. ``top_apri_keep`` drives tenant 0's a-priori
units itself for jobs of 14, 18, 6 and 32 coded bits, with TKEEP drawn at random on every beat and
random bytes from B on, while tenant 1 runs the same jobs from the normal source. The model takes the
beats as they were sent, so a block or a model that read a padding byte fails the comparison.

``top_apri_read_held`` follows ``top_read_held`` with a flagged feeder of 32-element jobs. The
feeder's load takes eight beats, so the victim's first read of each burst comes
``elem_load_beats(8, flagged)`` + 2 = 10 cycles after its issue, the store checker's cover point
``c_vec_read_held_flagged``. The two tests share one body. Each of the eight bursts must give a
read at 10 cycles with the writer out of credit, and the
feeder's loads reach ``c_apri_load_8`` of the a-priori checker.

The eight new runs pass in both builds on harnesses built without coverage. Every burst of
``top_apri_read_held`` gave one read at 10 cycles with the writer out of credit. The coverage merge
was not run with them, so the two cover points are reached by the rule above and not yet counted.

The register tests ``top_csr`` and ``top_axil_overlap`` treat the new registers as the rest of the
tenant page, and aim at 0x048 and 0x074 of the tenant pages as unmapped words, because DESC_FLAGS
(0x03C) and APRI_IN (0x06C) now take the two that they used before.

``top_apri_reset_end`` sends an a-priori beat of tenant 1 in the first cycle after ``rst_n`` is
released and one in the first cycle after a reset of tenant 1 ends. The tenant is disabled in both
cycles, so each beat must be dropped and counted in DROPPED and APRI_DROPPED and not in APRI_IN. The
global reset comes while all four tenants run flagged and unflagged jobs. Before the tenant reset, a
malformed flagged job sets the tenant's IRQ_STATUS while its IRQ_ENABLE is 0, a flagged job of 128
elements is in flight beside the jobs of the other three tenants, and an element of the tenant is
held on the port by TREADY, so that the reset cannot end before the beats start. IRQ_ENABLE is
written with 3 just before TENANT_RST. The end of the reset returns both registers to 0, so ``irq``
of the tenant, a flop, is first low in the second cycle after the end. From the cycle after the
reset starts until ``irq`` falls, the test sends a beat of the tenant in every cycle with the tag
that its next job will take, and holds these beats back from the job model. The counters cleared at
the end keep the last beat alone, so the test hands that beat to the model once the model has ended
the reset and reads 1, 1 and 0. Two flagged jobs and an unflagged one of the tenant follow and must
come out whole, and the flagged job in flight at the reset must never complete. The test fails
unless the beats ran without a gap from inside the reset to the cycle before ``irq`` fell. No port
shows the cycle of the end itself, so the test checks that the counters and the interrupt registers
are cleared at the same edge, and the tenant-ready model checks that the bit stays low in the first
cycle after the end. The reads of APRI_IN and APRI_DROPPED that the harness makes after every tenant
reset compare with the model's count at the read, which is 0 unless a beat arrived after the end.

``top_antenna_reset_end``, ``top_channel_reset_end`` and ``top_reduced_frontend_reset_end`` run the
same scenario with the beats on the antenna, channel or front-end stream. The beat carries random
data and is dropped because the tenant is disabled, so the test reads DROPPED 1, APRI_DROPPED 0,
APRI_IN 0 and ELEMS_IN 0 after each reset, and the model must count the same. TREADY of every input
stream is checked by the harness in every cycle out of reset, the beat's cycle included. The LLRs of
the tenant's jobs after the reset and of the other tenants' jobs are compared with the model. In the
array build both tests fail on DROPPED and are listed in ``dv/tests/known_issues.list``.

``top_apri_short_close`` runs six flagged 8-layer 64-QAM jobs of 128 elements (G = 96, units of three
beats) on tenant 0, whose a-priori stream closes with TLAST at the end of unit 19, inside unit 24,
on the first beat of unit 0, inside unit 40, at the end of unit 95 (the last of group 0) and inside
unit 96 (the first of group 1). In the first three the job's element stream waits until the job has
closed on the a-priori stream. The others do not fit in the 32-unit buffer, so the unit that carries
TLAST waits until the antenna stream has sent eight elements past it, or in the reduced build until
the vectors have stopped short of it. A good flagged job follows each, while the other three tenants
run six flagged and unflagged 8-layer jobs each. Each short job must fault with code 8 and deliver A
elements, and the model must move ELEMS_IN by A + 128 and DROPPED by 0 for the pair, and APRI_IN by
the a-priori beats sent. In the array build the release probe must show exactly 128 - A pulses of
``ing_ant_discard_o`` for the job, and in the reduced build the ready model must see vector A
discarded once.

``top_apri_next_overrun`` holds tenant 0's element stream, so that its a-priori units stay in the
buffer, and lets a flagged job of 64 elements (units of two beats) send 31 units and the first beat
of the 32nd, or 32 whole units. The first beat of the next flagged job is then driven while
``apri_tenant_ready`` is low. The first job must be cut (code 11) with 31 or 32 elements and the
next one overrun (code 10) with none, and the beat must be dropped and counted in DROPPED and
APRI_DROPPED. In a third case the next job's first beat carries TLAST and arrives while the bit is
high, after five units and one beat, so the first job is cut with five elements, the next one closes
with an early TLAST (code 8) and none, and the beat is taken and counted in APRI_IN. A good flagged
job follows each case while three other tenants run eight jobs each. The model's counter changes
are checked against these counts, and the ready model must see the cut and the overrun or the TLAST
on a first beat in each case.

The three new tests pass in both builds on harnesses built without coverage. The coverage merge was
not run with them.

Channel stream ahead
--------------------

``top_chan_far_ahead`` runs 40 jobs on each of four tenants. A job has one or four layers, drawn per
job, the minimum group size and 1 to G elements, so it needs one channel matrix. One job in four has
two groups and an early TLAST on the last beat of its first matrix (code 8), and its antenna stream
pauses after that group. The harness holds each tenant's antenna stream at the start of every job
and at that pause, and lets it go one step once the tenant's ``chan_tenant_ready`` bit has been low
for 1,200 cycles while channel beats wait to be sent. The channel stream therefore runs as far ahead
as its ready bit allows. Two matrices wait in the channel buffer and four in the Q buffers, and while
the antenna stream pauses inside a job closed early, that job holds no matrix and one more job can
close on the channel stream.

In every cycle the harness counts, per tenant, the jobs whose channel stream has closed and whose
antenna stream has not, as seen at the ports. The test fails when a count exceeds seven, the bound
that the microarchitecture gives for the antenna ingress's table of channel counts, and when no
tenant reaches seven. The list line also requires the line ``ingress_ant channel-count table peak N
of BOUND`` that the antenna ingress checker prints at the end of the run, and fails when N is above
BOUND. Every tenant reaches seven jobs, and the checker prints a peak of 7 of 7.

Vector credit
-------------

``top_vector_credit`` and ``top_reduced_vector_credit`` run an 8-layer feeder (tenant 0) beside a
1-layer victim (tenant 1, G = 16), so that the victim's elements issue while an 8-layer element is
pending on the load bus. The store checker reports every rewrite of a queue place that the load has
read, with the issue-to-read wait of the entry it held and whether its writer was out of credit at
the read.

A read may come at most ``load_beats(8)`` + 2 = 9 cycles after its issue, the store's bound, and a
longer wait fails the test. A victim element issued just after an 8-layer element is read behind
the whole 8-layer load, at least ``load_beats(8)`` = 7 cycles after its issue, and 8 or 9 cycles
when the gap cycle is inserted. The test counts the reads at 7 cycles or more that find the victim's
writer out of credit and needs at least 32 of them. It prints every wait with the number of reads at
it, and the count at 9 apart.

While the writer is out of credit its queue is full, so the only place it can write next is the one
whose entry was issued. A store that handed that place back at the issue would give the writer a
credit before the read, and the read would then find the writer holding a credit, or the writer
would have filled the unread place, which ``a_vec_read_before_rewrite`` flags and which the checker
does not report as a rewrite after a read. Either way no read counts, and the test fails. The test
also prints how many of the counted entries were written again sooner after the read than the read
came after the issue. It is not required, because in these runs the writers write again no sooner
than 20 cycles after such a read.

The victim's queue fills only while its writer runs ahead of its issues. With the reset quotas the
array build's victim issues its elements as fast as the rotation delivers them, so none of the 896
reads of ``top_vector_credit`` finds the writer out of credit. ``top_vector_credit_small_quota``
and its reduced counterpart therefore give the feeder CTX_QUOTA 124 and the victim 4, so that no
context is lent and the victim issues slowly, weights 1 and 4, so that the rotation serves the
victim first whenever it holds a credit, and victim jobs of 128 elements, a quarter of the feeder's,
so that the victim's reads fall while the feeder's loads run.

The count used to start at ``load_beats(8)`` + 1 = 8 cycles, on the reasoning that a delayed read
always includes a gap cycle. With two words a load beat, most delayed reads in the measured runs
come at 7 cycles, without a gap. The count therefore starts at ``load_beats(8)``, which
is the delay of a whole 8-layer load. At the old start of 8 cycles ``top_vector_credit_small_quota``
has 2 counted reads and would fail, and ``top_reduced_vector_credit`` has 44.

.. list-table:: Victim reads with the writer out of credit, by issue-to-read wait
   :header-rows: 1

   * - Run
     - Victim reads
     - Counted (7 cycles or more)
     - At 8 cycles
     - At 9 cycles
     - Longest wait
     - Result
   * - ``top_vector_credit``
     - 896
     - 0
     - 0
     - 0
     - 8
     - fails (known issue)
   * - ``top_vector_credit_small_quota``
     - 448
     - 47
     - 2
     - 0
     - 8
     - passes
   * - ``top_reduced_vector_credit``
     - 896
     - 45
     - 44
     - 0
     - 9
     - passes
   * - ``top_reduced_vector_credit_small_quota``
     - 448
     - 24
     - 23
     - 1
     - 9
     - fails (known issue)

In ``top_vector_credit_small_quota`` the victim's writer is out of credit at 228 of the 448 reads,
at every wait from 2 to 8 cycles. On a copy of the RTL whose store handed the credit back at the
issue, the same run counted none and failed. The reduced run with
the same settings reaches a read at the bound of 9 cycles with the writer out of credit, the case of
the store checker's cover point ``c_vec_read_held``, but counts only 24 reads, because its front-end
source refills the victim's queue more slowly than the rotation does.

Longest read wait
-----------------

``top_read_held`` and ``top_reduced_read_held`` reach the store checker's cover point
``c_vec_read_held``, a read of an issued entry ``load_beats(8)`` + 2 = 9 cycles after its issue
while the writer holds no credit. The credit runs reach it once at most, for two reasons. The wait of 9
cycles needs the 1-layer element to go to the engine of the pending 8-layer element ahead of it, and
an issue goes to the engine with the most free contexts, so two issues in a row share an engine
only when that engine had more free contexts than every other. The ingress of the reduced build also
keeps a credit in reserve inside a group, so its queue is full only after the last vector of a group
has taken the last place, and only until the next read.

The test builds both conditions from the rules of the interface specification. A third tenant, the
wall, has CTX_QUOTA 128 and submits eight rounds of one element with a budget of 2,048 nodes and
fifteen with 8,192 (4,096 and 12,288 in the array build, whose QR makes the wall fill more slowly).
They are 8-layer 256-QAM elements at 0 dB with L = K = 16, so every search runs out of budget. While
none of them has ended, each issue goes to the lowest-indexed of the engines with the most free
contexts, so the short elements land on engine 0 and the long ones fill engines 1 to 15. The test
requires a peak CTX_HELD of 128 for the wall, then 120 once the short elements are done, and 120
again after every burst.

An 8-layer feeder and a 1-layer victim (QPSK, 64 elements a job in groups of 8) wait at CTX_QUOTA 0,
with LEND_LIMIT 0, while the victim's job fills all 64 places. Its next job is held back at the
source. A burst writes the feeder's CTX_QUOTA of 2 and then the victim's of 6. Both feeder elements
issue to engine 0, the second waits on the load bus, and the victim's first issue lands in the cycle
before that element starts, so it waits for seven beats and the gap cycle. The burst ends when the
victim's job is out, the quotas return to 0 and the victim's next job fills the queue.

Each of the eight bursts must give one such read, as the store checker reports it when the place is
written again. Both builds have eight, and no other read at 9 cycles. The coverage data of each run
counts ``c_vec_read_held`` 9 times, once more than the reports, because no job is left to write the
place of the last such read again.

Front-end share
---------------

The QR and the rotation each divide their own cycles by weight, so the front-end share tests judge
each unit alone. ``spt_qrd_share_checker`` reports every grant, charge and refill of the QR, and
``spt_rot_share_checker`` every grant and refill of the rotation, each with the tenants that were
ready at it. ``spt_csr_share_checker`` reports the elements that the ingress accepts. The refill
cycles are the arbiters' own, and the readiness at them is counted at the ports from the rules of
the interface specification, not taken from the arbiters.

.. list-table:: Readiness and charges of the front-end units
   :header-rows: 1

   * - Unit
     - A tenant is ready when it is enabled, not in reset, and
     - Cycles charged to a tenant
   * - QR
     - it has a complete matrix and a free R slot, and fewer than four of its Q buffers are granted
       and not yet freed by the rotation or released by a group dropped for want of an R slot
     - the compute cycles of its groups, from the charge port of the QR arbiter
   * - rotation
     - an element that the ingress accepted has not yet been granted, one of its Q buffers is complete
       and it holds a vector credit
     - max(4, n) for each element granted and one for each release entry

A window of 100,000 cycles is backlogged for a unit when both tenants are ready at every refill of
that unit within it. This is the rule of the interface specification for the engines, applied to
each unit in its own cycles. In every backlogged window each tenant must get at least 0.95 of its
weighted share of the unit's cycles, and a unit that the test judges must have at least one
backlogged window. ``--judge`` names the units a run judges, both by default, and the others are
only printed. The QR charge is the one the unit hands its arbiter, so the test checks how the QR
divides those cycles, and the unit testbench holds the cycles of a group to the bounds of 200 and
640.

The test used to add each tenant's QR and rotation cycles, estimated from the requirements' QR
bound over G plus max(4, n) an element, and compare the sums in every window. The interface
specification defines no such sum, and the sum mixes the cycles of two units that are divided
separately, so its worst figure of 0.821 bounded nothing. The test now uses the per-unit rule above.

.. list-table:: Front-end share runs (L = 1, K = 0, 576-element jobs, tenant 1 runs half as many jobs)
   :header-rows: 1

   * - Run
     - Tenants (layers, G, weight)
     - Jobs of tenant 0
     - Judges
     - Backlogged windows
     - Worst share
     - Result
   * - ``top_frontend_share``
     - 4, 32, 1 and 8, 96, 1
     - 76
     - QR and rotation
     - QR none of 196, rotation none of 196
     - none
     - fails (known issue)
   * - ``top_frontend_share_rotation``
     - 4, 64, 1 and 8, 96, 1
     - 40
     - rotation
     - rotation 73 of 73, QR none
     - rotation 1.000
     - passes
   * - ``top_frontend_share_qr``
     - 4, 32, 2 and 4, 32, 1
     - 40
     - QR
     - QR 95 of 95, rotation none
     - QR 0.990
     - passes

``top_frontend_share_qr`` makes the QR the busy unit (98.9 %) with two 4-layer tenants of weights 2
and 1. Both tenants are ready at all 63 QR refills, and the QR gives tenant 0 66.8 % of its cycles.
The rotation is 67.0 % busy and is not judged. With two Q buffers a tenant the same run gave tenant
0 only 54.4 %, and tenant 0 had no free Q buffer at any of the 65 QR refills. The rotation took
every one of its groups at the commit and freed it 134 cycles later, so only the QR's own pipeline
held the buffer. A buffer is reserved at the grant, waits for the group ahead of it in the compute,
and is then computed and rotated, which together take longer than two groups (Microarchitecture,
spt_rot).

In ``top_frontend_share`` each tenant is limited by a different unit, so neither unit has a
backlogged window. The rotation is busy (100 %) and gives the 8-layer tenant 56.8 % of its cycles,
because the 4-layer tenant is ready at only 4,004 of its 5,248 refills. That tenant is limited by
the QR, which gives it 64.8 % of the QR cycles at 189 cycles a group of 32 elements, 43.2 % of the
rotation. The 8-layer tenant's groups wait for the rotation, so it has no free Q buffer at 180 of
the 185 QR refills. With three Q buffers a tenant the 4-layer tenant had 60.2 % of the QR and was
ready at 3,277 of 5,241 rotation refills, so the fourth buffer gives the 4-layer tenant more of both
units but leaves no window backlogged. The shapes and the weights decide this, because one WEIGHT
divides both units, and no buffer count makes both tenants wait at the same unit.
``top_frontend_share_rotation`` uses G = 64 for the 4-layer tenant, so that both tenants wait at the
rotation, and it keeps both tenants ready at all 2,703 rotation refills. On a copy of the RTL whose
rotation arbiter charged every element at most 4 cycles, that run failed with 0.667 of the 4-layer
tenant's weighted share.

Cut of an open front-end group
------------------------------

``top_reduced_cut_slots_full`` and ``top_reduced_cut_last_credit`` stop every issue of tenant 0
(CTX_QUOTA 0 and LEND_LIMIT 0), so no vector is read, no credit comes back and no R slot is freed.
Job A is sent up to an open group, each unit started only while ``fe_tenant_ready`` is high, and the
record header of job B then cuts the group while the bit is high.

.. list-table:: States of the cut
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Job A (QPSK)
     - Cut after
   * - ``top_reduced_cut_slots_full``
     - 1 layer, G = 8, N = 64
     - six groups and 3 vectors of the seventh (one R slot free), seven groups and 3 vectors of the
       eighth (eight R slots in use), and seven groups and 7 vectors (eight R slots in use and one
       credit left before the last vector)
   * - ``top_reduced_cut_last_credit``
     - 1 and 4 layers, G = 64, N = 128
     - 62 vectors of the first group at 1 layer (two credits left), and 63 vectors at 1 and 4 layers
       (one credit left before the last vector)

The first case of each test leaves a slot or a second credit free. In the others B's record has no
room, so the bit must stay low for 1,500 cycles after it. LAST_FAULT must then hold code 11 for A,
and DROPPED must read 0. CTX_QUOTA is then restored. A must deliver exactly the elements whose
vectors were sent (51, 59, 62 or 63) and B all of its elements, after A and equal to the model, and
LAST_DONE, LAST_FAULT, FAULTS and the fault log must show code 11 for A and no fault of B. The
watchdog fails a run that stops.

``top_reduced_record_close`` closes a group in exactly the cycle in which its record is done. The
group is then left open with its record committed, so a release entry must give back its R slot.
A checker bound to spt_ingress reports every ``ing_fe_record_done_o`` event to the harness by DPI,
with whether a beat of the tenant arrived in that cycle and the tenant-ready bit of that cycle. A
clean job of one group (4 layers, G = 32) first gives the number of cycles from the first offer of
the group's first vector to its record-done event. Each later job of one group sends its record and
holds its first vector for exactly that many cycles. The bit is low while the record is pending, so
the vector is an overrun and closes the job with code 10. A close is a hit when the checker reports
the record-done event and the vector in one cycle. The test closes jobs until it has 8 hits, one for
each R slot of the tenant, in at most 16 jobs, prints the count and fails with fewer. Each closed
job must deliver no element and leave LAST_FAULT at code 10 with its tag. A job of 10 groups must
then complete with every element equal to the model, and FAULTS and DROPPED must read one for each
close. A slot lost at every close leaves the tenant no R slot for that job, so its first record
header never finds the bit high and the watchdog fails the run. A beat of the next job in the
record-done cycle is itself an overrun, which a job's source cannot send, so
``top_reduced_record_commit_sweep_cut`` drives that beat directly (below).

``top_reduced_record_commit_close`` closes the group one cycle earlier, while its record is still
pending. Each job of one group (4 layers, G = N = 32) holds its first vector until one cycle before
the record-done event, taken as the last cycle in which the harness's ready model counts the record
as pending, so the vector is an overrun and closes the job with code 10. A close is a hit when it
lands in that cycle and the ready model counts a cancelled record. The specification cancels the
record there, so its R slot must come back and the bit must rise within 2,000 cycles. The test needs
10 hits, each with no element delivered and code 10 as the model gives it, and then a job of 10
groups equal to the model.

The other record commit tests use jobs of one group with 1 layer of QPSK (G = N = 8). The tenant's
source sends each group record, and the harness then drives one beat straight onto the front-end
port a set number of cycles after the last R row, whatever the bit. The other sources send nothing
while the harness drives the port. The beat is either the job's first vector or the record header of a next job that
is submitted with it and sends nothing else. The record-done events come from the checker used by
``top_reduced_record_close``. When the bit is low the beat is an overrun. A first vector then closes
its job with code 10, and a record header closes the open job with code 11 and the next job with
code 10. When the bit is high the beat is taken, and the job that took it is sent whole, its later
units only while the bit is high. After every beat the test checks the following:

- the code and the elements of each job, as the model gives them (no element for a closed job);
- the change of the model's FAULTS and DROPPED, as the rule of the close gives it;
- LAST_DONE and LAST_FAULT against the model's last completed and last faulted job of the tenant;
- a cancelled record in the ready model when the close came before the record-done event, and a
  group left open when it came in that cycle or later;
- the tenant's front-end bit high again within 2,000 cycles after the record-done event.

Each test then sends a job of 10 groups, more than the 8 R slots of a tenant, which must complete
equal to the model, and FAULTS and DROPPED must read as the model counts them. An R slot kept at a
close never comes back, so 8 such closes leave the tenant with no R slot, its bit stays low and the
run fails.

.. list-table:: Record commit tests
   :header-rows: 1
   :widths: 30 18 22 30

   * - Test
     - Beat
     - Tenants
     - Cycles of the beat
   * - ``top_reduced_record_commit_cut``
     - next record header
     - 0
     - one before the record-done event, 10 hits in at most 20 beats
   * - ``top_reduced_record_commit_close_tenant2``
     - first vector
     - 2, with tenant 0 running jobs of 64 elements, two at a time
     - one before the record-done event, 10 hits in at most 200 beats
   * - ``top_reduced_record_commit_cut_tenant2``
     - next record header
     - 2, as above
     - one before the record-done event, 10 hits in at most 200 beats
   * - ``top_reduced_record_commit_sweep``
     - first vector
     - 0, 1 and 2 in turn
     - 1 to 25 after the last R row, 10 beats at each
   * - ``top_reduced_record_commit_sweep_cut``
     - next record header
     - 0, 1 and 2 in turn
     - 1 to 25 after the last R row, 10 beats at each

A hit is an overrun in the cycle before the record-done event that the ready model counts as a
cancelled record. A clean job first gives the number of cycles from its last R row to its
record-done event, 24 with no other traffic. Beside tenant 0's jobs that number varies, so each
beat is aimed by the number seen most often so far. Over the two listed runs on tenant 2 and 16
more with other seeds, the record-done event came 24 to 82 cycles after the last R row, and 180 of
657 beats were hits.

The sweeps cover every cycle against the record's commit and its record-done event. Offsets 1 to
23 are overruns while the record is pending, so the record is cancelled. Offset 24 is an overrun in
the record-done cycle, which leaves the group open with a release entry. At offset 25 the bit is
high, so the first vector is taken and its job completes, or the next job's record header cuts the
open group, which is left open, and the next job is sent whole. A beat counts at its offset only
when its record-done event comes as many cycles after the last R row as in the clean job. Because
the beat is driven directly, the record header of the next job is sent at every offset, including
the record-done cycle, where it is an overrun. Tags are 8 bits and the harness finds a job's
completion by its tag, so tenant 0 takes offsets 1 to 9, tenant 1 offsets 10 to 18 and tenant 2
offsets 19 to 25, each after a clean job of its own and each followed by its own job of 10 groups.

Next job's beat on the element streams
--------------------------------------

``top_antenna_next_overrun``, ``top_channel_next_overrun`` and ``top_reduced_frontend_next_overrun``
follow ``top_apri_next_overrun`` on the streams that carry the elements. Tenant 0 runs three cases,
each a job A followed by a job B whose only beat is its first one, driven directly, and a good job C,
while three other tenants run eight jobs each. Jobs have 4 layers, 64-QAM and G = 32.

.. list-table:: Cases of the next job's beat
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - A stops after
     - B's beat
   * - ``top_antenna_next_overrun``
     - 31 elements and the first beat of the 32nd, or 32 elements, with A's channel stream held so
       that its elements stay in the antenna buffer
     - while ``ant_tenant_ready`` is low
   * -
     - 5 elements and one beat
     - with TLAST while the bit is high
   * - ``top_channel_next_overrun``
     - 5 matrices and the first beat of the 6th, or 6 matrices, with A's antenna stream held, so that
       four matrices wait in the Q buffers and the rest in the channel buffer
     - while ``chan_tenant_ready`` is low
   * -
     - 2 matrices and one beat
     - with TLAST while the bit is high
   * - ``top_reduced_frontend_next_overrun``
     - the last R row of group 1, while its record is pending
     - while ``fe_tenant_ready`` is low
   * -
     - the beat at which it waits with tenant 0's output stalled, once its reorder buffer and vector
       queue are full (a record header after 320 vectors)
     - while the bit is low
   * -
     - 3 vectors of group 1
     - with TLAST while the bit is high

A job A has 64 elements on the antenna stream, 256 on the channel stream and 512 on the front-end
stream, and it starts only once the block knows of B. Each unit of A on the antenna and channel
streams waits until the ready model's count of units has held for 1,000 cycles (16 on the antenna
stream), so the QR has taken every matrix it can before the next one starts. The stalled case fails
when A is sent whole before the bit falls. In the cases with the bit low, A must close with code 11
and B with code 10, and B's beat must be dropped and counted in DROPPED. With the bit high, B must
close with code 8 and its beat must be taken. B sends nothing else, so in the array build C's first
beat on B's other stream cuts B there and B keeps code 10 or 8. A must deliver the elements that it
completed before the cut (31, 32 and 5 on the antenna stream, 160, 192 and 64 from the matrices
sent, 32, 320 and 35 vectors), B none and C all of its elements. The model must move DROPPED by one
or zero, ELEMS_IN by A's elements and C's, and FAULTS by two, and the ready model must see one cut
and the overrun or the TLAST on a first beat.

The three tests pass on harnesses built without coverage. Each was also run on a copy of the
harness that expects code 11 for B in the cases with the bit low, and failed there on both of those
cases. The coverage merge was not run with them.

Jobs after a close and after a tag wrap
---------------------------------------

A job is known on every stream from 8 cycles after its SUBMIT write is answered, so its first beat
must be taken in any later cycle after the close of the job before it, however short the jobs are.
These tests send each job's first beat as early as that rule and the tenant-ready bits allow. Their
sources leave no idle cycle after a close, where the other tests leave 10.

.. list-table:: Close and tag-wrap tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``top_short_jobs_close``
     - Six unflagged jobs of tenant 0 with tags 0 to 5, each 1 layer of QPSK, G = 8, L = 2, K = 0,
       budget 16 and N = 1, 1, 2, 1, 3, 2. Every SUBMIT is answered before any beat, and the streams
       start 100 cycles after the last answer. The ``_apri`` runs flag every job.
   * - ``top_short_jobs_random``
     - 24 jobs on each of two tenants with N from 1 to 3, 1 or 2 layers, random QAM orders and
       G = Gmin(n), submitted ahead and sent as above. The ``_apri`` runs flag every job.
   * - ``top_apri_close_next``
     - Flagged job A (3 layers of 64-QAM, N = 25, G = 24) and flagged job B (1 layer of QPSK,
       N = 13, G = 8). The a-priori stream is driven directly. B's SUBMIT is answered 4 cycles
       before A's last a-priori beat, and B's first beat follows 5 cycles after A's last.
   * - ``top_reduced_fe_close_next``
     - Five pairs of flagged jobs, each 1 layer of QPSK and G = 8. Job A (N = 18) closes its
       a-priori stream with TLAST on unit 15, so its front-end stream runs in discard mode up to its
       TLAST. A's last beat waits until the front-end bit has been high for 16 cycles and job B
       (N = 22) has been submitted. It is then sent 8 - g cycles after B's SUBMIT answer, and B's
       record header follows g idle cycles after it, 9 cycles after that answer, for g = 0 to 4.
   * - ``top_tag_wrap_malformed``
     - Job tag 0 (1 layer of QPSK, N = 1, G = 8, L = 2, K = 0, budget 8) with its streams started in
       the same cycle, so its element is complete before its matrix. Then 255 jobs with
       DESC_ELEMS = 0 take tags 1 to 255, and a job with N = 3 takes tag 0 again, its streams again
       side by side. The ``_apri`` run flags the two tag-0 jobs.
   * - ``top_first_beat_at_8``
     - Flagged jobs of tenant 0, each 1 layer of QPSK, N = 1, G = 8, L = 2, K = 0, budget 16, with
       every stream driven directly. Job B's first beat goes on the streams under trial exactly 8
       cycles after the cycle of its SUBMIT write response handshake. B is first the tenant's first
       job and then a job after a quiet tenant, with every stream under trial. In the other trials
       job A waits at its last beat on the streams under trial, and that beat goes from 2 cycles
       before B's handshake to 7 cycles after it, one trial for each offset. The streams under
       trial are each stream alone and, in the array build, all three together. An offset of 0 or
       less is aimed from the cycle of B's submit request and the shortest delay from request to
       handshake seen so far, and the trial is repeated, up to 12 times, until it lands.
   * - ``top_short_jobs_four_tenants``
     - All four tenants, each with 256 jobs of 1 to 3 elements, 1 or 2 layers of QPSK or 16-QAM and
       G = Gmin(n), with every stream driven directly. The jobs go in rounds of 64 a tenant, and a
       round starts only when all its jobs have been submitted, so every tracker starts it with six
       jobs of each tenant in the window and 58 in the list, and ends it with both empty. A job's
       last beat waits until every tenant with a job going on the stream can send its last beat,
       or for 256 cycles, and the waiting last beats then go one a cycle. Each round starts with 32
       jobs of one element a tenant. The ``_apri`` runs flag every job, so the a-priori stream,
       with one beat a unit, closes a job in every cycle at the start of a round, 128 cycles in a
       row in the listed runs.

Every job must deliver all its elements with no fault, except job A of ``top_reduced_fe_close_next``,
which must close with code 8 and 15 elements, and the malformed jobs, which must complete with
code 1. The model must count no dropped beat. A test fails when none of its jobs started in the
cycle after a close (``top_short_jobs_close`` and the random runs), when B's first a-priori beat
missed its cycle, when a gap of ``top_reduced_fe_close_next`` or an offset of
``top_first_beat_at_8`` was not reached, or when a stream of ``top_short_jobs_four_tenants`` has
fewer than half its closes in the cycle after a close of another tenant, no run of four such closes,
or, with more than one stream, no cycle in which two tenants close jobs on different streams. One
stream carries one beat a cycle, so two tenants never close jobs on the same stream in the same
cycle.

Each test was also run on the RTL without the ingress's window of upcoming jobs, where every one
failed. The close tests dropped beats, raised code 8, 11 or 12 faults and lost elements, and the
flagged back-to-back runs hung. ``top_reduced_fe_close_next`` failed at g = 3. The array tag-wrap
tests lost two of the three elements of the second tag-0 job, and the reduced ones failed on
assertions of ``spt_desc_checker``. The unflagged back-to-back runs of the reduced build passed there,
so that build lists only the flagged ones. With the window and the close-order check that moves
past malformed jobs, all thirteen tests pass, and so do eight more seeds of the random run with
three tenants, three layers and flagged jobs (``short_jobs_sweep_1`` to ``_4`` on each build).

The first-beat and four-tenant tests were also run, with the checker assertions off, on a copy of
the RTL with faults planted in ``spt_ingress_track``, in both builds.

.. list-table:: Planted tracker faults
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - every learnt job reaches the trackers 4 cycles late
     - ``top_first_beat_at_8`` fails when job A closes 1 cycle before B's SUBMIT answer, because B's
       first channel beat is dropped and B is closed as an overrun. ``top_reduced_first_beat_at_8``
       fails in its first trial, the tenant's first job, whose front-end bit then differs from the
       harness's model and which never completes.
   * - the same, 1 to 3 cycles late
     - Both pass, because the job is still known in time for a beat 8 cycles after the answer.
       With the assertions on, ``a_learn_bound`` fails from 1 cycle in the array build and from 2
       in the reduced build.
   * - a refill is lost when another tenant closes a job on the stream in the cycle in which the
       refill reaches the window
     - All four ``short_jobs_four_tenants`` lines fail with tenant-ready bits that differ from the
       harness's model, and faults or elements that the model does not predict.
       ``top_short_jobs_random_apri`` and ``top_reduced_short_jobs_random_apri`` fail as well,
       ``top_short_jobs_random`` and ``top_short_jobs_close_apri`` pass.
   * - no refill in a cycle in which the stream closes a job
     - Both flagged four-tenant lines fail, the unflagged ones pass, and so do
       ``top_short_jobs_random_apri``, ``top_short_jobs_close_apri`` and
       ``top_reduced_short_jobs_random_apri``.
   * - no refill in a cycle in which another tenant closes a job on the stream
     - The four-tenant lines pass, because a tenant can refill in the cycles of its own closes.
   * - a refill of one job a cycle
     - The four-tenant lines pass, because no stream of these tests closes more than one job a
       cycle.

The double-close tests send beats that each close two jobs. In the directed ones (``top_double_close_*``
and ``top_reduced_double_close_*`` without ``load``) one tenant submits 10 jobs, or 64 in the ``_64``
runs, each 1 layer of QPSK, N = 1, G = 8, L = 2, K = 0, budget 32, and every SUBMIT is answered
before any beat. On the stream under test each even job sends nothing and each odd job sends its
first beat with TLAST, one a cycle, so each beat cuts the even job (code 11) and closes its own with
an early TLAST (code 8), or on the a-priori stream completes its one-beat unit. The other streams
send every job whole 60 cycles later. Each job must close with its own code and accepted count and
complete in order, FAULTS, ELEMS_IN, DROPPED and the a-priori counters must change as the model
predicts, LAST_DONE and LAST_FAULT must name the last job, and with 16 faults or fewer the fault log
must hold exactly the predicted entries. The test fails when the beats did not go in consecutive
cycles. The ``load`` runs give each of four tenants 128 jobs of 1 layer of QPSK, N = 1 or 2, and
plan each stream of each tenant mostly as pairs of a job that sends nothing and a job whose first
beat carries TLAST, sometimes as an overrun. One tenant first runs its pairs alone and then all four
run theirs at once, with the first 64 jobs of each tenant submitted before any beat. They fail
unless one tenant closes two jobs in 8 consecutive cycles and a run of 16 such cycles includes all
four tenants (11 to 14 and 30 to 61 were reached), and every job must complete in order with the
model's faults, counts and elements. Their fault logs overflow, so a wrong code there is caught by
LAST_DONE, LAST_FAULT, FAULTS or a logged entry only. On the RTL with a close-record FIFO of four
entries a stream and tenant, every one of these lines failed, with faults no beat carried, wrong
accepted counts or jobs that never completed, and the close-record checker fired.

The wrap-record tests (``top_wrap_record_*`` and ``top_reduced_wrap_record_*``) fill the queue of
tenant 0 so that the close records of two jobs 63 tags apart meet in one slot pair. Job tag 0
completes alone, and tags 1 to 64 are then submitted, so tag 64 takes slot 0 while tag 1 in slot 1
is still open. Every job has N = 1, G = Gmin(n), L = 2 and K = 0, with 1 layer of QPSK, or 3 layers
of 64-QAM when the a-priori stream leads, so that a TLAST on the first beat of an a-priori unit is
early. Tag 1 is flagged. The leading streams are named in the test (``fe``, ``antenna``,
``channel``, ``antenna_channel`` or ``apri``). On them every job from tag 2 to 63 closes with TLAST on
its first beat (code 8), and of tags 1 and 64 the one named in the test (``older`` or ``younger``)
does the same while the other is sent whole. The other streams hold tag 1 until tag 64 has closed on
the leading streams. QUEUE must then read 0x140, as the model's open jobs give, and 100 cycles later
the held streams send tags 1 and 64 whole and every other job with TLAST on its first beat. Among
tags 2 to 63, the ``one`` and ``three`` runs make one or three jobs malformed (N = 0) and the
``even`` runs two. When the a-priori stream leads, every job is flagged except two more unflagged
jobs in the ``one`` and ``three`` runs and one in the ``even`` runs. The jobs that leave no close
record on the leading stream are thus odd in number except in the ``even`` runs, which puts the two
records of the slot pair in either order. The front-end stream leads in the ``older`` runs only,
because a flagged job's vector waits for its a-priori unit.

Every job must complete in order with the code and accepted count that the model gives, so tag 1
either closes with code 8 and no element or delivers its element with the model's LLRs and no fault.
FAULTS must rise by 63, LAST_DONE must name tag 64, and LAST_FAULT must name the youngest faulted job
that is not malformed, because faults are reported in tag order. The tenant's interrupt is disabled
at the hold, so nothing reads the fault log during the release. The log must then hold exactly the
first 16 faults in tag order, FAULT_LOG_STATUS must show the entries lost, and IRQ_STATUS must have
both bits set. Before the release the log may hold only the faults of malformed jobs. The tests are
33 lines, 24 in the array list and 9 in the reduced list.

The wrap-lookup tests (``top_wrap_lookup_*``) reach the same slot pair from the antenna buffer, which
looks up a job's channel count for an element whose job has already closed on the channel stream.
Job tag 0 of tenant 0 completes alone, and tags 1 to 64 are then submitted, each 1 layer of QPSK,
N = 1, G = 8, L = 2, K = 0 and budget 16. Tag 2 is malformed in every run, tag 33 as well in the
``two`` run, and tags 33 and 63 in the ``three`` runs. The channel stream sends tag 1's matrix
whole and one beat with TLAST (code 8) for every later job that is not malformed, while the antenna
stream holds tag 1's element. Every later job then sends its element whole, which the block must
discard because its matrix never came. In the ``after`` runs tag 1's element goes 100 cycles after
tag 64's channel close. In the ``before_g`` runs it goes 100 cycles after the channel close of the
job before tag 64, and tag 64's channel beat follows the element's last beat after g idle cycles
(g = 0, 1 or 16). In the ``tenants`` runs tenant 1 runs 96 jobs of two elements at the same time,
one or more of them open when tag 1's element goes, and starts no matrix from 16 cycles before the
element until tag 64 has closed, so that tag 64's beat can take its cycle. A run fails when the
element or tag 64's beat missed its cycle.

Tag 1 must deliver its element with the model's LLRs and complete without a fault, every other job
of tenant 0 must complete with code 8, or 1 when malformed, and no element, and every job of tenant
1 must deliver all its elements. FAULTS must rise by 63 and ELEMS_IN by 1, LAST_DONE and LAST_FAULT
must name tag 64, and every fault-log entry must be one that the model predicts.

.. list-table:: Wrap-lookup results
   :header-rows: 1
   :widths: 36 32 32

   * - Runs
     - Slots 2i and 2i+1 at one address of a bank
     - Each slot in its own half of a bank word
   * - ``one_after``, ``three_after``, ``one_after_tenants``
     - fail: ``spt_ingress_jobs_checker`` fires at tag 64's channel close, and tag 1 completes with
       code 8 and no element although ELEMS_IN counted it
     - pass
   * - ``one_before_0``, ``three_before_0``, ``three_before_tenants``
     - fail: tag 1's element is counted in ELEMS_IN and never leaves, ``spt_ingress_ant_checker``
       fires, and the tenant hangs with 64 jobs open
     - pass
   * - ``two_after``, ``one_before_1``, ``one_before_16``
     - pass
     - pass

The three runs that pass on both are kept because each checks a case that the others miss. In
``two_after`` the close records of tags 1 and 64 take different banks. In ``one_before_1`` tag 64's
channel beat comes one cycle later than in ``one_before_0``, and in ``one_before_16`` it comes while
tag 1's element is still inside the block.

Register port
-------------

The harness normally issues one AXI4-Lite access at a time. ``top_axil_overlap`` drives the port
from a master with separate read and write channels, each of which offers its next access as soon
as the previous one has been taken, with AW and W in either order or together, and BREADY and RREADY
held low for up to eight cycles. It first offers 400 pairs of a read and a write, mostly of the same
register, at offsets of up to four cycles, then lets both channels run free for 1,600 accesses. Every
tenant is idle, so a register model predicts every register except CYCLES, which must rise from read
to read. The test fails on a response that differs from the model applied in the order the port
served the accesses, on BVALID and RVALID high together, and on an order that the interface
specification does not allow. It also fails when one of its cover counts (a read served while a
write waited and the reverse, AR, AW and W offered in one cycle, a held response with the other
channel waiting, an access in the cycle after a response, a read that shows the order in its data)
stays at zero.

Counters during a tenant reset
------------------------------

``top_reset_counters`` sets every counter of a tenant, holds one of its elements on the port with
TREADY low, and resets it. The counters are read during the reset against the model, which keeps
them through the reset and clears them when it ends. A submit and two input beats during the reset
must be counted, the held element must leave without being counted, and every counter must read 0
once TENANT_RST reads 0. Before the reset the test waits until ELEMS_IN equals the model.
``top_reset_counters_inflight`` resets the tenant while accepted elements still wait in the front
end. In every array-build test the antenna ingress checker requires that the elements handed to
the rotation never outnumber those counted in ELEMS_IN in earlier cycles, and that the elements
counted and not yet handed on are still in the antenna buffer.

Same-cycle collisions
---------------------

``top_collisions`` sweeps an event over 21 or more cycles around the response of a register access:
a dropped beat against a clearing write of DROPPED, an element sent against a clearing write of
ELEMS_OUT and against a 1 written to IRQ_STATUS[0] as its job completes, a fault against a read that
pops the full fault log, and the end of a tenant reset against a write of DESC_ELEMS and of CLIP of
that tenant. The outcome must change once as the event moves later, and never back. The checkers
``spt_csr_collision_checker`` and ``spt_csr_fault_log_checker`` report each collision that falls into
one cycle to the harness. The test fails unless every pair but the CLIP write met in one cycle at
least once, and the trial in which they met must end as the interface specification says for that
cycle (the increment kept, the status bit set, the fault logged, the write undone by the end of the
reset).

Isolation runs
--------------

The hog of the isolation runs submits rank-deficient elements at 0 dB and holds its tenant-ready
output bit low. By default its elements get the run's budget, so each one exhausts it, completes and
waits in the hog's reorder buffer. Once its 256 reorder entries are taken the hog must stop issuing,
and it holds no engine while the others run. ``--hog-budget`` sets another budget, and
``top_isolation`` keeps the largest one (2^20 - 1), whose few elements hold their contexts for the
whole run.

Because the stalled hog retires nothing and issues in order, its NODES counter rests at the model's
node count of its first 256 elements exactly when its reorder buffer is full, and a count above that
means it issued past its reorder entries, which fails the test. The run prints the fraction of
100,000-cycle windows through which the buffer stays full, and ``--require-rob-full`` sets the least
fraction that passes. The share of each other tenant in every window and its job latency against the
same load with the hog idle are held to the specification's limits of 0.95 and 1.10.

At the end of each run the hog is reset by a TENANT_RST write. Its ready bit stays low until the
first cycle of that reset (the first cycle in which BVALID of the write is high) and is raised in
the next cycle, while the reset is still in progress, so no hog element can leave before the reset
and none may be chosen during it. ``top_requirements_hog`` and its reduced counterpart end the same
way. Each run prints the number of hog elements that left before the reset, which is 0 in all eight
runs of both builds. The share and latency are measured before the reset.

The per-tenant table that the harness prints gives two shares. The engine share is the tenant's part
of the NODES counters over the run, so a hog that spends engine cycles without delivering shows there.
The delivered share is the tenant's part of the model's node counts of the elements that came out.

Share after a reconfiguration
-----------------------------

The share target applies to a window only while the tenants it compares are backlogged in the sense
of the interface specification, that is, while each of them is contending in every cycle in which
the deficits are refilled. The scheduler checker reports every refill at which an enabled tenant is
not contending, with the reason (no element at the head of its queue, no free reorder entry, no
context available to it, or no free context in any engine in the cycle before). It decides this
from the queue heads, reorder counts, held contexts and register values, not from the scheduler's
own contention signal. A window that contains such a refill is not judged.

In the reconfiguration runs the windows start 10,000 cycles after the reconfigured tenant is enabled
again, once the contexts that the others borrowed have drained, and not before its first new job has
left the output. That job's 0 dB elements run to the new budget cap of 2,000 nodes. While the
slowest of them holds the tenant's oldest reorder entry, the elements behind it finish and take the
other 255 entries, and the tenant stops contending. The windows end when the first tenant's source
has sent its last beat. The test prints the worst share over every window and over the backlogged
windows, and fails when no window is backlogged or a backlogged one is below 0.95.

The reconfigured tenant (tenant 1) gets weight 3 beside three tenants of weight 1 and CTX_QUOTA 32.
In ``top_tenant_reconfig`` and ``top_reduced_tenant_reconfig`` its new CTX_QUOTA is 64. It then
holds all 64 contexts at a refill in every window, so it is not contending there, no window is
backlogged, and both runs fail. They are listed as known issues. Until the windows were restricted
to backlogged ones these runs judged every window, and the reduced run passed with 0.953.
``top_tenant_reconfig_large_quota`` and its reduced counterpart give the tenant CTX_QUOTA 96
(``--quotas=32,96,32,32``, of which the harness takes the reconfigured tenant's entry). It then holds
at most 74 or 75 contexts, and every window is backlogged. On a copy of the RTL whose scheduler
refilled every tenant by QUANTUM whatever its weight, the array run failed. The three tenants of
weight 1 then held their whole quotas at refills, so no window was backlogged, the worst share over
every window was 0.554, and ``a_credit`` of the scheduler's deficit checker fired.

.. list-table:: Shares after the reconfiguration, 25,000-cycle windows
   :header-rows: 1

   * - Run
     - New CTX_QUOTA
     - Backlogged windows
     - Worst over backlogged windows
     - Worst over every window
     - Result
   * - ``top_tenant_reconfig``
     - 64
     - 0 of 22
     - none
     - 0.950
     - fails (known issue)
   * - ``top_reduced_tenant_reconfig``
     - 64
     - 0 of 23
     - none
     - 0.953
     - fails (known issue)
   * - ``top_tenant_reconfig_large_quota``
     - 96
     - 20 of 20
     - 0.990
     - 0.990
     - passes
   * - ``top_reduced_tenant_reconfig_large_quota``
     - 96
     - 20 of 20
     - 0.987
     - 0.987
     - passes

Reset runs
----------

The random reset run (``--test=reset_random``) keeps all four tenants busy and resets them one at a
time. Every tenant keeps two jobs open. A job has 1 to ``--layers`` layers with a QAM order drawn per
layer, a group size from Gmin(n) to 2 Gmin(n), 1 to ``--elems`` elements, an SNR from 0 to 25 dB, L
from 1 to 16, K from 0 to 16 and a budget from 2n to 2n + ``--budget`` - 1. Each tenant gets a
weight from 1 to 8, a CTX_QUOTA from 4 to 48, a random CLIP and RTS_THR, and one tenant in four a
BUDGET_CAP from 6 to 205. The ``llr_tenant_ready`` bit of each tenant is high, toggles at random or
stays low for up to 2,800 cycles, in spells of a few thousand cycles. TREADY is dropped with a
probability of 0, 0.1, 0.3 or 0.6 that changes every 2,000 to 6,000 cycles. These runs leave
``--backpressure`` at 0, because it also delays BREADY, and the harness would then take a TENANT_EN
write as done some cycles after the block has taken it.

The run makes ``--jobs`` tenant resets, at least seven. The first seven are aimed at the places
below in a random order, and later ones at places drawn at random. Each place is reached through the
ports alone. A reset that misses its place is counted and made anyway, and the next reset aims at the
same place again, at most three times in a run.

.. list-table:: Places of the tenant reset
   :header-rows: 1
   :widths: 22 78

   * - Place
     - How the reset is placed
   * - any cycle
     - 0 to 3,000 cycles after the previous step
   * - front end
     - 0 to 600 cycles after the first input beat of one of the tenant's jobs
   * - store
     - after 1,500 to 4,500 cycles with the tenant's CTX_QUOTA at 0 and another tenant's at 128, so
       that the lendable pool is empty and none of its elements can issue
   * - engines
     - within 64 cycles of a nonzero CTX_HELD read, while a job of 4 to 11 elements at 0 dB with
       L = K = 16 and a budget of 3,000 to 8,000 has none of its elements out
   * - reorder buffer
     - after 1,500 to 5,500 cycles with the tenant's ``llr_tenant_ready`` low
   * - output FIFO
     - with TREADY held low under another tenant's element on the port
   * - output port
     - with TREADY held low under the tenant's own element, in half the cases after its first beat
       has gone, while the other tenants' ``llr_tenant_ready`` bits are low

A quarter of the resets are followed by the harness's register accesses in the first cycles after
the reset ends, and half of the others by a SUBMIT write to the tenant right behind the TENANT_RST
write. When the reset is over the tenant gets new settings or its old ones back. After one reset in
three, beats with the last tag of the tenant are replayed (four on the antenna or front-end stream
and two on the channel stream). The tenant is then enabled with a new job, and it is reset again
only after that job has completed. Halfway through the run ``rst_n`` is held low for 3 to 8 cycles, between two
tenant resets or during one, with a register read and an input beat in the first cycle after the
release, and every tenant then starts again with new settings. The harness takes the release as the
specification gives it, at the third rising edge after ``rst_n`` rises, and from that cycle it
requires every TREADY high and accepts the first access.

The run fails on any of these:

- an element of any tenant that differs from the model, comes out of order, twice or not at all;
- an element of the reset tenant that starts after the TENANT_RST write was answered, more than one
  element of the tenant finishing after that, or none when its element was held on the port;
- a change of the tenant's DONE_COUNT or LAST_DONE while TENANT_RST reads 1;
- TENANT_RST reading 1 for longer than 2,048 cycles plus the cycles in which the tenant's element was
  stalled on the port by TREADY, or a reset that has not ended after 20,000 cycles;
- a submit during the reset answered OKAY, REFUSED above 0 after it, CTX_HELD above 0 after the
  reset, or a register that the reset rule sets and the harness reads afterwards;
- a first job after a tenant reset that does not complete, or 50,000 cycles without progress on any
  stream;
- a place that no reset reached, or no global reset.

.. list-table:: Reset runs
   :header-rows: 1
   :widths: 30 38 32

   * - Test
     - Jobs and resets
     - Stress
   * - ``top_reset_random_small``
     - 1 to 4 layers, up to 32 elements, budget up to 2n + 63, 14 resets
     - many one-beat elements in the output path
   * - ``top_reset_random_wide``
     - 1 to 8 layers, up to 96 elements, budget up to 2n + 255, 12 resets
     - 8-layer groups in the front end, elements of up to four beats
   * - ``top_reset_random_long``
     - 1 to 8 layers, up to 48 elements, budget up to 2n + 2,047, 10 resets
     - long searches in the engines
   * - ``top_reset_random_qr_flush``
     - as ``top_reset_random_small``, with the seed ``qr_flush_13``
     - a tenant reset while the QR load reads that tenant's channel columns, which once left the
       column sum of the next group, of another tenant, started on the aborted partial sum
   * - ``top_reset_random_own_job``
     - as ``top_reset_random_small``, with the seed ``own_job``
     - a further small run, in place of the unnamed seed that first showed the same fault on the
       reset tenant's own next job

The others have a counterpart in the reduced list with the prefix ``top_reduced_``. In place of
``top_reset_random_qr_flush`` the reduced list has ``top_reduced_reset_random_row_request`` (seed
``row_request_9``), a run in which a killed context drops the LLR unit's row request before its grant,
which the search checker once did not allow. Each line takes about 25 s on a loaded 8-core machine.

Initial values
--------------

The harness starts every flop and RAM word at a random value, and ``--init-seed`` draws them apart
from the test seed. The lines in the table below run their test twice with the same test seed. The
first run writes the value of every output port in each cycle from the first cycle with ``rst_n``
high (``--port-log``) and makes every check of the test. The second, with the initial-value seed in
the table, compares its own ports with that log in every cycle (``--port-compare``). It fails at the
first cycle in which a port differs and prints the cycle, the port, and both values, and it fails
when the two runs end in different cycles. The handshake ports, the tenant-ready bits and ``irq``
are compared in every cycle. BRESP, RDATA, RRESP and the TDATA, TKEEP, TDEST, TUSER and TLAST of the
output are compared while their VALID is high, because AXI leaves them free otherwise and datapath
flops are not reset. The cycles in which only such a payload differs are counted and printed. Both
runs must pass.

.. list-table:: Lines that compare a second set of initial values
   :header-rows: 1
   :widths: 50 50

   * - Line
     - Initial-value seed of the second run
   * - ``top_bringup``
     - ``top_init_bringup``
   * - ``top_qam_mixed``
     - ``top_init_qam_mixed``
   * - ``top_apri_random`` (a-priori traffic and backpressure)
     - ``top_init_apri_random``
   * - ``top_tenant_reset``
     - ``top_init_tenant_reset``
   * - ``top_tenant_reconfig_large_quota``
     - ``top_init_tenant_reconfig``
   * - ``top_chan_far_ahead``
     - ``top_init_chan_far_ahead``

The reduced list compares the same tests, named with the prefix ``top_reduced_`` and with
``top_reduced_init_`` in place of ``top_init_`` in the seed, except the last. The check was tried on
a copy of the harness in which the second run holds the last beat of the first channel matrix for
one cycle. The second run of ``top_bringup`` then fails where ``m_axis_llr_tvalid`` first differs.
Holding the first antenna beat instead changes no port in that test, because its elements wait for
the QR.

In every line the output payloads differ between the two runs in many cycles in which their VALID
is low. ``dv/tests/seed_sweep.sh`` and ``make coverage`` take only lines that start with the
harness, so they leave these lines out. In CI both runs of a line write their coverage counts to the
same file, and the merge reads those of the second run.

Seed sweeps
-----------

``dv/tests/seed_sweep.sh`` runs the harness lines of a list whose names match a pattern with new
seeds, two at a time. The seed of each run is the line name and an index (``top_qam_16_3``), so a
failing run is repeated from its name, and options after the index range are added to every line:

.. code-block:: text

   dv/tests/seed_sweep.sh dv/tests/reduced.list '^top_reduced_cut$' 201 3 --layers=8 --group=96 --qam=4 --elems=200

The summary line of a sweep gives the passes, failures and CPU time of its runs.

The last sweep ran on f6aaeef with indices 1 to 40 on 36 lines. In the array build these were the
mixed-QAM, layer-sweep, back-pressure, ready-toggle, tenant-reset, reset-window, malformed, early
and late TLAST, cut, wrong-tag, overrun, fault-log, fault-order, a-priori random, a-priori wide and
a-priori budget-mix lines. The reduced build ran the same lines except fault order, and added the
front-end format, record-last and cut-record lines. The sweep made 680 runs of the array build and
760 of the reduced build, and 1,423 passed. The runs took 6,649 s of CPU time, except those of array
indices 2 to 8, which were not timed and took about 1,070 s of wall-clock time.

Of the 17 failures, 13 are array runs of ``top_apri_budget_mix`` in which the checker of
``spt_ingress_apri`` sees the a-priori buffer read at the slot of a unit being written. The LLR
bytes of those runs match the model. ``top_apri_read_during_write`` reduces the case to one tenant
with an unflagged and a flagged job of one element each. The array build reads the a-priori RAM on
every first antenna beat that the rotation reads, and drops the block of an unflagged element
through its keep register, so such a read may meet a write at its slot. The assertion was too strict
and now holds only for a kept read. ``top_apri_read_during_write`` and the 13 runs then passed. It was
shown to fail on a copy in which every read is kept. Three reset-window runs (array index 25,
reduced indices 26 and 39) reached no reset with the tenant's first beat on the port in its first
cycle, because the windows are hit by random timing. ``top_reset_window_first_beat_missed`` and
``top_reduced_reset_window_first_beat_missed`` keep the seeds of the first two. The reduced one is
listed as a known issue. The array one reaches the window since the ingress learns every job once
and releases the reset through a copy for each unit, which moved the timing of its run, and it
passes. In three budget-mix runs (array indices 12 and 21, reduced index 14) every
drawn budget stopped every search and the test failed its own check of the mix. The last job of the
test now runs at the budget cap, and those runs pass that check. The array build's three random
reset lines then ran with indices 1 to 34, and all 102 runs passed in 1,773 s of wall-clock time,
with the CPU time not taken. The reduced build's random reset lines, the link lines and the
isolation, throughput, limit and accuracy lines were not swept.

An earlier sweep found case 18 of the design review (``top_reduced_cut_record``) and two faults of the
harness, both fixed: an overrun test whose antenna job fitted in the 32-element antenna buffer, so
that its ready bit never fell (``top_overrun_small_job``), and the watchdog below.

A run fails after 50,000 cycles (``--watchdog``) without a beat on any stream, plus eight cycles for
each node that the model gives the oldest element still to leave, taking the largest over the
tenants. One element with an unlimited budget can search longer than the fixed limit
(``top_corner_mixed_long_search``).

Egress testbench
----------------

``unit_spt_egress`` drives ``spt_egress`` alone from sixteen modelled engines of eight contexts.
Reorder entries are allocated per tenant in order, as the scheduler allocates them, with at most 256
outstanding, and elements of 1 to 4 beats finish out of order after 0 to 5,000 cycles. A reference
written from the Output stream and Tenant reset sections of the interface specification predicts
every beat: TDATA under TKEEP, TKEEP, TLAST, TUSER and TDEST, the order within each tenant, no
element lost or sent twice, a stalled beat held, and an element started only in the cycle after its
tenant's ready bit was high. The sent, counter and reorder-free events are checked against the
elements that left. The run also holds the egress to the microarchitecture's back-to-back beats and
to one element every 5 cycles (6 for elements of four beats) for a lone tenant.

The testbench powers up with ``rst_n`` high and pulls it low at the first falling clock edge, so that
the asynchronous reset acts before the first rising edge. In every cycle in which ``rst_n`` is low,
TVALID, the sent and counter events and the reorder-free bits must be low. A reset held low from
time 0 has no falling edge in simulation, and the flops would then keep their random start values
until the first rising edge, which some seeds show at the ports. The run passes at every seed from
1 to 10 (``make unit UNIT=spt_egress SEEDS="1 2 3 4 5 6 7 8 9 10"``), and the list runs seed 1.

Tenant resets come at random and at set places: a first beat in the first cycle of the reset, a
ready bit high only in that cycle, an element held by TREADY, an element half sent, complete
elements behind a low ready bit, results reaching the egress in the first two cycles of the reset,
and a full reorder buffer. No element of the tenant may start after the first cycle of its reset,
the element on the port must finish, and the reset must end within 2,048 cycles plus the cycles in
which TREADY stalls that element. Global resets come in mid-traffic, each followed by a result beat
in the first cycle after it. A pick is checked against round robin whenever another tenant has had a
complete head and its ready bit high for 12 cycles, and a complete head left waiting for 8 cycles on
an idle output fails the run. The run fails when one of its scenarios was never reached.

``unit_spt_egress_rotation`` runs the same testbench with ``+rotation`` and holds every pick to the
pick rule of the Output stream section. In every cycle its reference finds the candidates and
whether the output is free, as that section defines them, from the result handshakes, the ready
bits, the flush bits and the picks it has seen. A pick must come in exactly the cycles in which the
rule makes one, and it must be the first candidate after the tenant chosen last. Two to four tenants are first backlogged with
complete elements of each size, their ready bits high and TREADY high or random, and four stretches
of traffic follow with random ready bits, TREADY, result times and tenant resets. The run fails on a
pick of another tenant, a missing pick and a pick without a candidate, each reported with the seed,
the cycle, the candidates and the expected tenant, and when no pick had two candidates. The egress
passes it at every seed from 1 to 20 (``+seed=1`` to ``+seed=20``, run by hand), and the list runs
the default seed.

Rotation testbench
------------------

``unit_spt_rot`` drives ``spt_rot`` alone. The testbench plays the QR, which writes a group's
columns and commits the buffer one group at a time, the antenna ingress, which shows each tenant's
oldest element and returns its beats, a-priori block and done tag, and the store, which pops entries
at random or stalls. Every vector entry is compared with the bit-exact model, whose rotation is in
turn checked against the interface formula, and every release entry with the R slot of the group
that ends without its last element. The run holds the mean element interval to max(4, n) at each
layer count, the share of two backlogged tenants to within 5 % of their weights over 6,000 cycles,
and the saved credit of an idle tenant to one refill. It covers stale buffers, jobs cut with nothing
after them, saturated lanes, credit stalls, tenant resets in mid-traffic and a global reset.

In two phases an element is offered after a random gap: up to 3 cycles with a quarter of the gaps up
to 150 in the gap phase, and up to 6 cycles with one in twenty up to 60 in the random traffic.
Elsewhere the next element is offered in the cycle after a pop. Whenever a tenant offers no element,
its element fields carry random values, half of them with the tag and group at or just after its
oldest held buffer. The antenna read data is random in every cycle that follows no read of an
offered element, and the a-priori data in every cycle that follows no beat-0 read of one. The
Microarchitecture section on spt_rot allows neither a release nor a grant to rest on those fields.
The run fails on:

- a store entry that differs from the model's next entry for its tenant, and a release entry where a
  vector is due;
- a Q buffer free while an element of that buffer's group still waits at the ingress;
- an antenna read or a pop of a tenant that offers no element;
- a free, a read, a pop or a store write of a tenant after its flush is done.

It also fails when no cycle had fields newer than a held group whose elements were still waiting,
because the checks above could not then see a release that ignores the valid bit.

Two of the share runs give one tenant jobs of a single element in a larger group, so each job writes
a vector and then a release entry. The share counts each release as one cycle, as the interface
specification charges it. By the weights, a rotation that charged releases nothing would give tenant
0 of the first run a counted share of about 0.385, beyond the tolerance. No copy of the RTL with
that fault has been run.

.. list-table:: Release charge share runs (``make unit UNIT=spt_rot SEEDS="1 2 3 4"``)
   :header-rows: 1

   * - Tenant with releases (weight, n)
     - Other tenant (weight, n)
     - Releases in the window
     - Share of the first tenant
     - Rule
   * - 1, 4
     - 2, 4
     - 400
     - 0.3333
     - 0.3333
   * - 2, 2
     - 1, 8
     - 852
     - 0.6685
     - 0.6667

The run passes at seeds 1 to 4 (``make unit UNIT=spt_rot SEEDS="1 2 3 4"``), and the list runs the
default seed. On a copy of the RTL whose release of a stale head did not need an offered element,
the run failed at each of those seeds in the phase with long gaps. The bound checker's
``a_grant_offered`` stopped it first (cycles 80,695 to 80,710). With that assertion also removed
from the copy, the testbench reported a Q buffer freed while an element of its group waited and then
a release entry where a vector was due.

Lane-count testbenches
----------------------

``unit_spt_rot_mac``, ``unit_spt_qrd_lanes`` and ``unit_spt_qrd_pivot`` each drive one part of the
front end alone, in two instances in one run: one at the package lane count (64, 16 and 16) and one
at the reduced count that ``syn/config.mk`` gives its layout (4, 2 and 3). The Makefile reads the
reduced count from ``PNR_PARAMS_<part>``, and the build fails when that line is missing. The
reference is a C++ model written from the Numeric conventions and Sorted regularized QR sections of
the interface specification:

- rotation MAC: ``ybar = sat24(rnd(sum over the lanes of conj(q) y, 11))``
- QR lanes: an update gives ``sat24(a - rnd(r q, 15))`` per part, a copy gives a unchanged, and a
  dot over the five chunks of a column gives ``sat24(rnd(x, 15))``
- pivot unit: ``q = sat16(rnd(a inv, shift))`` per part, and a norm is the sum of re^2 + im^2 over
  the five chunks of a norm run

Operands are drawn uniform over the port range, from the extreme codes (the most negative code and
the one above it, -1, 0, 1, the largest code, and +/-2^14 for q), with every lane at the largest
magnitude of one sign so that the sums saturate, and at typical sizes that stay clear of
saturation. The rotation bench also puts rounding ties on both parts. The QR lanes get copies,
updates of the pivot column and of other columns, and the five chunks of a dot column interleaved,
with random gaps. The pivot bench runs q passes of five chunks with norm runs and copies between
them. A norm chunk never comes in the same cycle as a q pass chunk, and a copy never writes the
chunk that the pass reads in that cycle, because the sequencer issues neither. q is checked at the
column output and at the read port in every cycle.

Every result must come at the latency of the microarchitecture's stage table: 4 cycles for an
update, a copy or a q chunk, and 5 for a dot or a norm. The rotation MAC must have the same latency
at both counts. Each bench resets its part in mid-traffic, offers ops during the reset that must
not be taken, and offers one in the first cycle after it that must be. The pivot unit's column
register is written without a reset, so only q passes are offered to it during the reset. A run also
fails when a port was never checked or no result saturated. The rotation MAC is held to the
saturation check at 64 lanes only, because 4 lanes cannot reach the 24-bit limit.

Each bench failed on planted faults of its part, each applied to a scratch copy of the RTL:

.. list-table:: Planted faults
   :header-rows: 1

   * - Test
     - Fault
     - Seen at
   * - ``unit_spt_rot_mac``
     - imaginary pair sum of stage 2 subtracts its second lane
     - both counts
   * - ``unit_spt_rot_mac``
     - padded pair sums set to all ones instead of zero
     - 4 lanes only
   * - ``unit_spt_qrd_lanes``
     - update rounding constant of the imaginary part 2^14 instead of 2^14 - 1
     - both counts
   * - ``unit_spt_qrd_lanes``
     - an empty lane group counted as one lane
     - 2 lanes only
   * - ``unit_spt_qrd_lanes``
     - stage-1 valid set, not cleared, by reset
     - both counts
   * - ``unit_spt_qrd_pivot``
     - rounding half of q dropped
     - both counts
   * - ``unit_spt_qrd_pivot``
     - norm accumulation never restarted after the last chunk
     - both counts

The three pass at seeds 1 to 5 (``make unit UNIT=<part> SEEDS="2 3 4 5"`` and the default seed), and
the list runs the default seed.

Code coverage
-------------

``make coverage`` builds the harness of each build with Verilator line and user coverage in
``build/cov``, runs every top-level test of both lists on those harnesses, merges the counts with
``verilator_coverage`` and reports per file over ``rtl/``. A test's own result is not judged there,
but a test that leaves no coverage data fails the step. Counts of instances of one module are added
together. A line is covered when a block that contains it ran. Branch arms are the if, else and case
arms and both arms of every conditional operator. Toggle and expression coverage are not collected.

The step fails when line or branch-arm coverage over ``rtl/`` is below 90 %, or when a cover point
above was never hit. The cover points of the other checkers are listed when never hit, but do not
fail the step. Exclusions are listed in ``dv/coverage/exclusions.tsv`` (file, the text of the
excluded line, reason). The text must match exactly one line of the file, so an edit above the
line does not move the exclusion. Only code that no legal stimulus can reach is excluded. The step also fails when an
excluded point was reached, or an exclusion matches no point.

CI builds the test lists' own harnesses with coverage instead, and ``make coverage-merge`` reads
the counts that each top-level test left in ``build/cov/data``. The report and its rules are the
same, and a top-level test of either list without counts fails the step.

Formal proofs
-------------

``make formal`` runs SymbiYosys on three wrappers in ``formal/``. Each drives one unit from free
inputs under the rules that its neighbours keep. A failed proof, an unreached cover statement and an
undecided result all fail the target, and every task fails after 30 minutes.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 26 46 28

   * - Wrapper
     - Properties
     - Engine and depth
   * - ``spt_sched_drr_fv``, two tenants at weights 1 and 2 with QUANTUM 3, and at 3 and 1 with
       QUANTUM 5
     - the share bound of the interface specification, the one-quantum cap, the deficit floor, and
       that every cycle of service is paid from the deficit while both tenants contend
     - k-induction (smtbmc with yices, four steps), without a bound
   * - ``spt_egress_rob_fv``, two tenants with four reorder entries each
     - the head is the oldest element and is offered only once complete, and a completion flag is
       set by its own element and cleared by its retirement
     - abc pdr, without a bound
   * - ``spt_egress_fv``, two engines and two tenants with two reorder entries each
     - elements leave in allocation order, once each and uncorrupted, none before it completes, and
       a completed oldest element leaves within 24 ready cycles
     - abc bmc3 to 18 cycles

In the scheduler wrapper an element's overhead is formed as the scheduler forms it, from a free
layer count, a-priori flag and coded-bit count (2 to 8 bits a layer), so it reaches P = 72. A tenant
has at most 12 node expansions pending after an issue, so the deepest overdraft V is 83 and the
share bounds are 261 and 362 for the two weight sets. The wrapper keeps only the weighted service difference
``w_b * S_a - w_a * S_b``, because the service totals grow without limit. The same bound is the
concurrent assertion ``a_share_bound`` in ``spt_sched_checker``, checked for every pair of tenants in
every harness test. There V is taken from the most contexts the tenant has held and the largest
effective budget at the head of its queue since reset.

The whole egress wrapper, with its RAMs and output pipeline, does not close under abc pdr in 17
minutes (two of its nine properties are proved), so it is proved to 18 cycles only. Every wrapper
also has cover statements that must be reached within 16 or 20 cycles.

Elaboration
-----------

``make elab`` reads each build with Yosys ``read_slang`` at full size (16 engines), flattens it and
checks it. No latch cell may remain after ``proc``, and ``check -assert`` must find no undriven or
multiply driven net and no combinational loop. The design is flattened because a loop can pass
through module ports. A module-by-module check at full size was tried and needs nearly as much time
and memory. The flattened check takes about 2 minutes of CPU time and 4 GB for each build.
