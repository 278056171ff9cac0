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
``top_reduced_``, except ``top_chan_ahead``, which needs the channel stream, and the share, lending
and lone-tenant runs, which measure the array build only.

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
   * - isolation from a hogging, stalled tenant
     - Measurement conditions
     - ``top_isolation``, ``top_requirements_hog``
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
     - ``top_refusals``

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
   * - ``c_fault_elems`` to ``c_fault_format``
     - a job takes each fault code from 1 to 12
   * - ``c_refused_queue_full``
     - a submit to an enabled tenant finds 64 jobs in its queue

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
