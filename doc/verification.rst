Spinetail-MIMO test plan
========================

Both builds are verified at the top level by a C++ Verilator harness that drives the ports the way a
driver and its sources would, and checks every LLR byte, TUSER flag, register read and interrupt
against the bit-exact transaction-level model in ``dv/model``. The model and the tests are written
from the interface specification. The engine, the QR and the register block also have testbenches of
their own, and a floating-point model with exhaustive max-log search sets the accuracy bounds.
Assertions sit in checker modules bound to the units and are on in every harness build, so an
assertion failure fails the test that caused it.

Tests are listed in ``dv/tests/array.list`` and ``dv/tests/reduced.list``, one per line. Each uses
its own name as the seed, except the two runs of the command given in the requirements, which keep
its seed of 11. ``make test VARIANT=array`` and ``make test VARIANT=reduced`` run them.
Every top-level test in the array list has a counterpart in the reduced list with the prefix
``top_reduced_``, except ``top_chan_ahead``, which needs the channel stream, and the share and
lone-tenant runs, which measure the array build only.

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
   * - sorted regularized QR and rotation
     - Sorted regularized QR (array build)
     - every array test, ``unit_spt_qrd``
   * - weighted engine shares between tenants
     - Engine-cycle accounting and scheduling
     - ``top_tenants_weights``, ``top_tenants_two``
   * - aggregate throughput and engine utilization
     - Measurement conditions
     - ``top_throughput``, ``top_requirements_run``
   * - aggregate throughput of a lone tenant
     - Measurement conditions
     - ``top_lone_tenant``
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
     - ``top_charge_spent``, ``top_no_lending``, ``top_mixed_layers``, ``top_frontend_share``
   * - output backpressure, global and per tenant
     - Output stream
     - ``top_backpressure``
   * - channel stream a job ahead of the antenna stream
     - Input streams
     - ``top_chan_ahead``
   * - vector room held until the read, with every read of a 1-layer tenant's full queue delayed
       behind an 8-layer element on the load bus while its writer waits
     - Input streams
     - ``top_vector_credit``
   * - clip level changed between jobs, taken from the submit snapshot
     - Jobs
     - ``top_clip_change``
   * - global reset in mid-traffic, and an access and a beat in the first cycle after it
     - Clock and reset
     - ``top_global_reset``
   * - tenant reset in mid-traffic while the others run, then reconfiguration
     - Tenant reset
     - ``top_tenant_reset``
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
     - ``top_tenant_reconfig``
   * - contexts held against CTX_QUOTA, with idle enabled tenants and with a pool of disabled
       tenants' contexts, read from CTX_HELD during the run
     - Engine-cycle accounting and scheduling, Register map
     - ``top_no_lending``, ``top_lending``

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
   * - overrun (code 10)
     - ``top_overrun``
   * - beat of the next job (code 11)
     - ``top_cut``
   * - front-end record with a bad order or diagonal (code 12)
     - none yet
   * - beat with an unknown tag
     - ``top_wrong_tag``
   * - submit to a full queue, a disabled tenant and a tenant in reset
     - ``top_refusals``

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

``accuracy_model`` runs in the first phase of the array list, beside the builds, and took 97 s there
on a loaded 8-core machine. Both top-level runs use budget 2^20 - 1, L = 16 and K = 16 at the
unclipped conditions of the target, because at 10 dB and above most LLRs of these constellations
reach the clip. The harness
test ``accuracy`` with ``--dump=PREFIX`` writes the job records, channel codes and sample codes that
it drove to ``PREFIX.cases`` and the LLR bytes and exhausted flag of every element, as it left the
block, to ``PREFIX.res``. The test fails unless every element of every job came out whole, and the
harness still compares every byte with the bit-exact model. The list line then runs ``compare`` on the
two files and removes them only when both checks pass. The file names carry the shell's process
number, so the same line run by ``make coverage`` at the same time writes files of its own. The node
count and the ML bits of an element
are not visible at the ports, so the results file has ``-`` in both fields and ``compare`` reads the
hard decision from the LLR signs. A code of 0 then reads as bit 0, which is why ``ml_match`` of these
runs is below the model's and why they set no bound on it.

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

The per-tenant table that the harness prints gives two shares. The engine share is the tenant's part
of the NODES counters over the run, so a hog that spends engine cycles without delivering shows there.
The delivered share is the tenant's part of the model's node counts of the elements that came out.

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
fail the step. Exclusions are listed in ``dv/coverage/exclusions.tsv`` (file, line or range,
reason), and only code that no legal stimulus can reach is excluded. The step also fails when an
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
     - abc bmc3 to 16 cycles

In the scheduler wrapper an element's overhead is at most 15 and a tenant has at most 12 node
expansions pending after an issue, so the deepest overdraft V is 26 and the share bounds are 90 and
134 for the two weight sets. The wrapper keeps only the weighted service difference
``w_b * S_a - w_a * S_b``, because the service totals grow without limit. The same bound is the
concurrent assertion ``a_share_bound`` in ``spt_sched_checker``, checked for every pair of tenants in
every harness test. There V is taken from the most contexts the tenant has held and the largest
effective budget at the head of its queue since reset.

The whole egress wrapper, with its RAMs and output pipeline, does not close under abc pdr in 17
minutes (two of its nine properties are proved), so it is proved to 16 cycles only. Every wrapper
also has cover statements that must be reached within 16 or 20 cycles.

Elaboration
-----------

``make elab`` reads each build with Yosys ``read_slang`` at full size (16 engines), flattens it and
checks it. No latch cell may remain after ``proc``, and ``check -assert`` must find no undriven or
multiply driven net and no combinational loop. The design is flattened because a loop can pass
through module ports. A module-by-module check at full size was tried and needs nearly as much time
and memory. The flattened check takes about 2 minutes of CPU time and 4 GB for each build.
