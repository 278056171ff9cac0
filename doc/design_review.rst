Design review
=============

The architecture plan was reviewed before any design work against the requirements alone. The
reviewers worked concrete cases through the plan and reported only faults they could show. A second
reading of the plan added cases 12 to 14. Case 15 was found later by a top-level test. Cases 16 to 19
are faults of the RTL. Cases 16 and 17 were found by the random reset runs and by a test of the
close rules, case 18 by a seed sweep and case 19 by a test of the counters read during a tenant
reset. Cases 20 to 22 were found by reading the RTL and the test results against the plan. After cases 16 and 17, the flush, abort and close paths of the ingress, QR, rotation and
store were read for further state that a tenant reset or an early close leaves half-updated, and
that reading found no other fault. Case 23 was found by tracing a Q buffer through a top-level
share run, and case 24 while the exact rule of the tenant-ready bits was written. Cases 25 to 29
come from a review of the soft-input plan before any work on it, and cases 30 to 32 were found while
its specification was written. Cases 33 to 35 are faults of the RTL and the specification found by
working short jobs, tag wraps and weak layers through them, and case 36 by reading the constraints
of the unit layouts.
Each fault below is fixed in the specification or the RTL, and the last column names the test or
run that covers it, or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The regularized QR makes the tree metric ||y-Hs||^2 + sigma^2 ||s||^2. A 16-QAM amplitude
       flip moves the LLR by several LSBs and the tree minimum is the biased point, not ML.
     - high
     - Every level adds -sc2 s^2 + g, the center uses rd/e, and the per-level constants are fixed
       in the specification (Level constants).
     - ``make accuracy`` (model against exhaustive max-log, including unclipped runs at 0 and 5 dB with
       clip 127); the top-level tests hold the RTL to the model bit for bit
   * - 2
     - One ingest pointer for two independent streams drops a channel matrix sent a job ahead of
       the antenna stream.
     - high
     - An ingest pointer and beat count per stream and tenant, each advanced by its own TLAST.
     - ``top_chan_ahead``
   * - 3
     - 128 reorder entries cap a lone tenant at about 45.5 M elements/s with budget-exhausting
       elements.
     - medium
     - 256 entries per tenant.
     - ``top_lone_tenant``, in which a lone tenant reaches 48.0 M elements/s at 99.9 % engine utilization with
       budget-exhausting elements (budget 128 at 0 dB), and 59.7 M elements/s at the throughput
       condition
   * - 4
     - Round-robin by unit of work in the front end gives a 4-layer tenant 76 % of its share against
       an 8-layer tenant.
     - high
     - QR and rotation arbitrate by weighted deficit in their own cycles.
     - ``top_mixed_layers`` runs the failing case (8 layers at G = 96 beside 4 layers at G = 64 at
       the throughput condition) and gives each tenant 1.00 of its engine-cycle share.
       ``top_frontend_share`` (4 layers at G = 32 beside 8 layers at G = 96, L = 1, K = 0) cannot
       show the front-end share, because the load bus and not the front end limits the rate there
       (0.83 of half the front-end cycles, known issue). ``unit_spt_qrd_share`` shows it at the QR
       alone, with a 4-layer and an 8-layer tenant backlogged and Q buffers and slots always free,
       and needs each tenant's fraction of the compute cycles (matrix pop to commit) within 5 % of
       its weighted share at weights 1:1 and 1:3. It found that a refill in the QR arbiter capped the
       credit of a tenant waiting out its hold-off after a pop, so groups alternated whatever the
       weights (0.285 of the cycles for the 4-layer tenant at both weights). With that fixed it
       measures 0.503 and 0.251. ``unit_spt_rot`` checks the rotation's share at weights 1:3 within
       5 %.
   * - 5
     - An early TLAST leaves Q buffers and R slots of groups that get no elements, and the job never
       completes.
     - high
     - A fault closes the job at an element boundary. The rotation frees stale Q buffers and writes
       release entries for their R slots; completion counts accepted elements.
     - ``top_early_last``, ``top_early_last_boundary``, ``top_late_last``, ``top_cut``,
       ``top_overrun``
   * - 6
     - After a tenant reset, tags restart and stale beats of an old job are taken as the new job's
       data.
     - high
     - Tags continue across a tenant reset; beats of other tags are dropped and counted.
     - ``top_tenant_reset`` (stale beats of an old job after the reset, then new jobs)
   * - 7
     - The clip level is sampled at submit by the search and live by the LLR unit.
     - high
     - Clip, threshold and budget cap are snapshotted at submit; a reset tenant stays disabled.
     - ``top_clip_change``
   * - 8
     - The mean node count at the throughput condition ranges from 38 to 122 depending on the
       repeated-tree-search bit order, so utilization or rate can miss.
     - high
     - The bit order is fixed (class 1 then class 2, tree order); L and K of the throughput run are
       fixed from the model's mean node count.
     - model table in the specification (Measurement conditions); ``top_throughput`` reports the
       mean
   * - 9
     - Budget 1 at 8 layers reaches no leaf, and a tiny budget escapes the engine-cycle accounting.
     - high
     - An effective budget below 2n is malformed; the deficit is charged an overhead per element.
     - ``top_malformed``, ``top_malformed_8`` (budget 2n-1 and 2n, and through the budget cap)
   * - 10
     - A hog with the largest budget pins borrowed contexts for millions of cycles.
     - high
     - Contexts of an enabled tenant are never lent; only elements within the lending limit use the
       pool of disabled tenants' contexts.
     - ``top_isolation`` (the hog uses the largest budget); ``top_lending`` (CTX_HELD of a tenant
       within the lending limit must reach its quota plus the disabled tenants' pool and never pass
       it, and a tenant above the limit must never pass its quota)
   * - 11
     - The six-stage search pipeline may not fit 2.6 ns.
     - medium
     - Stage plan with a carry-save interference sum and a precomputed compare; early synthesis of
       the engine.
     - ``make synth DESIGN=spt_tse`` and ``make sta DESIGN=spt_tse`` at the slow corner before
       placement: setup met, worst slack +173 ps (no wire load; the layout has not been run)
   * - 12
     - Two malformed jobs in a row get no beats, so no TLAST moves the ingest pointers and the next
       valid job's beats are dropped as unknown tags. The tenant hangs.
     - high
     - A malformed job is closed on every stream at submit; the ingest pointers and the next-job test
       skip it.
     - ``top_malformed`` (pairs of malformed jobs, some with beats, then a valid job)
   * - 13
     - Charging the whole budget at issue starves a tenant with a large budget and later lets it
       outbid the others after the refund.
     - high
     - The deficit is charged a fixed overhead at issue and node expansions as they happen; saved
       credit is capped at one quantum.
     - ``make formal`` (deficit accounting and the one-quantum cap, unbounded at two tenants);
       ``top_charge_spent`` (tenant 1 at budget 65,536 and then 128), in which every tenant gets at
       least 0.999 of its weighted share in every 100,000-cycle window
   * - 14
     - Lending the contexts of enabled but idle tenants triples another tenant's job latency when it
       becomes active.
     - high
     - Contexts of an enabled tenant are never lent.
     - ``top_no_lending``, in which the job latency of a newly active tenant rises 1.4 % beside a
       tenant running budget-512 elements; the test also reads CTX_HELD every 256 cycles and requires
       that tenant to reach its quota of 32 and never pass it while the enabled idle tenants hold
       none
   * - 15
     - The tenant reset rule did not say which cycle starts the reset on the output. The output
       picks an element in the cycle in which the TENANT_RST write is taken, so its first beat is on
       the port in the first cycle of BVALID, and the testbench dropped its prediction there. The
       stalled hog of ``top_isolation_budget`` showed it as an element that the model did not
       predict.
     - medium
     - The reset is in force from the first cycle of BVALID, and an element whose first beat is on
       the port in that cycle or earlier is sent in full. The RTL already did this. The testbench
       now keeps the prediction of that element and fails any element of the tenant that starts
       later.
     - ``top_reset_window`` and ``top_reduced_reset_window`` (48 resets each, timed against the
       tenant's output, which must include a first beat in the first cycle of BVALID, an element
       held by TREADY, an element half sent, an idle output and contexts held just before the
       write); ``top_isolation_budget``
   * - 16
     - A tenant reset while the QR load reads that tenant's channel columns stops the read inside a
       column, so the column-sum first flag stays cleared and the next group loaded, of any tenant,
       sums its first column onto the aborted partial sum. Its norms, pivot order and R are wrong, and
       every LLR of that job differs from the model.
     - high
     - The load restarts the column sum at every job (state StJob).
     - ``unit_spt_qrd`` (flush mid-column, then a group of another tenant) and the assertion that the
       first read of a load finds a fresh column sum; ``top_reset_random_qr_flush``, in which 23
       elements of another tenant's job differed from the model before the fix
   * - 17
     - Job A's antenna stream is cut inside a group by job B, whose first beat carries TLAST, and B
       has three channel matrices. A's partial group and its empty last group hold both Q buffers of
       the tenant, because only a newer element frees a stale buffer. B's matrices wait for a Q
       buffer, B never closes on the channel stream and the tenant hangs. At 48 elements B closes,
       but its matrices fill the channel buffer and the next job C hangs.
     - high
     - The ingress gives the rotation a done tag per tenant, the tag of its oldest buffered element
       or its ingest position. A full Q buffer of an older job is stale and is freed with a release
       entry.
     - ``top_cut_close``, ``top_cut_close_48``, ``unit_spt_rot`` (a cut job and a job without
       elements with nothing after them)
   * - 18
     - In the reduced build a job is cut after the header of a group record and before its last R
       row (one layer, G = 8, one element, cut after the header). The tenant-ready bit falls after
       the header and never rises again, so the beat of the next job that would close the cut job
       (code 11) cannot be sent without an overrun, and the tenant stops until it is reset.
     - high
     - While the rows of a record arrive, the bit follows the same room rule as between groups (a
       free slot, no record commit or release outstanding, one vector credit), and a beat of the
       next job is taken exactly when the bit is high (see case 21 for a beat inside an open
       group). The specification states the rule for a record in progress.
     - ``top_reduced_cut_record``, and the assertion of ``spt_ingress_fe_checker`` on the bit
       between vectors
   * - 19
     - In the array build ELEMS_IN counted an element when it left the antenna buffer for the
       rotation, not when it was accepted. A tenant reset that finds the last group of a job in the
       input buffers, with its antenna beats and channel matrix all received, drops those elements
       uncounted, so ELEMS_IN reads 96 during the reset where 128 elements were accepted.
     - medium
     - The ingress counts an element in the cycle in which its last antenna beat or its group's
       channel matrix completes it, whichever is later. A matrix can accept up to 32 buffered
       elements at once, so the count to the registers is up to 32 a cycle per tenant.
     - ``top_reset_counters_inflight``; the antenna ingress checker, which requires the elements
       handed to the rotation never to outnumber those counted before
   * - 20
     - The load bus of 256 bits carried an element in load_words(n) beats, 6 at 4 layers and 13 at 8,
       so it delivered at most 64 M elements per second at 4 layers and 29.5 M at 8, below the
       rotation's one element every max(4, n) cycles. At 8 layers the bus, not the front end, set
       the rate, and the front-end share could not be measured.
     - medium
     - The bus is 512 bits and carries two record words a beat from even and odd slot banks, with
       one idle cycle between two elements for the same engine, so an element takes at most
       max(4, n) cycles of the bus. The charge at issue counts the new beats (P = 71).
     - ``top_throughput_8_qpsk``, ``top_throughput_8_16qam`` and their reduced counterparts,
       ``top_frontend_share``, the same-engine gap assertions of ``spt_rstore_load_checker`` and
       ``spt_tse_load_checker``, and the ``layer_pairs`` scenario of ``make unit UNIT=spt_engine``
   * - 21
     - In the reduced build a beat of the next job arrives inside an open group while the tenant
       has every R slot in use, or one vector credit left before the group's last vector. The
       ready bit is high, but the cut needed its own slot and two credits, so the beat was dropped
       as an overrun (code 10) where the specification expects a cut (code 11).
     - medium
     - A cut is judged by the ready bit alone. The cut group's release entry uses the credit that
       every open group keeps in reserve, and the next job's record waits for a free slot and a
       credit before it commits, with the ready bit low until then.
     - ``top_reduced_cut_slots_full``, ``top_reduced_cut_last_credit``, and the cut assertions of
       ``spt_ingress_fe_checker``
   * - 22
     - With two to four tenants backlogged and every ready bit high, a complete head counted for
       the output pick only once its first two beats had been read ahead, and the read-ahead
       shared one round robin and one meta port among the tenants, so a tenant could be passed
       over for several picks.
     - low
     - Each tenant reads ahead through its own data and meta RAM, so a head becomes a candidate at
       a fixed time after its last result beat, and the specification states the candidate rule
       and the round-robin order exactly.
     - ``unit_spt_egress_rotation``, the pick-rule assertions of ``spt_egress_checker`` and
       the egress proof in ``make formal``
   * - 23
     - A QR group reserves its Q buffer at the grant, one group ahead of its compute, and the
       rotation frees it 8 cycles after the group's last element, so a buffer is held for more
       than two QR groups (478 cycles on average at 64 x 4). With weights 2 and 1 the heavier
       tenant had no free Q buffer at every QR refill and got 54.4 % of the QR instead of 66.7 %.
     - medium
     - Each tenant has four Q buffers in ``spt_rot``. Three were enough for this case.
     - ``top_frontend_share_qr`` (worst 0.990 of the weighted share) and the buffer assertions of
       ``spt_rot_checker`` and ``spt_qrd_arb_checker``
   * - 24
     - In the reduced build a front-end group is closed by an overrun vector or a beat of the next
       job in the cycle of its group record's record-done event. Neither a release entry nor a
       cancel was made, so the committed R slot stayed in use until a tenant reset.
     - medium
     - A group closed in the cycle of its record-done event gets a release entry for the new slot.
     - ``top_reduced_record_close``, which fails by the watchdog on the RTL before the fix
   * - 25
     - A cut on one stream puts the a-priori buffer out of step. Flagged job 9 (N = 128) gets its
       a-priori TLAST after unit 39: element 40 waits for a unit that never comes, or takes unit 0
       of job 10. An early antenna TLAST leaves units 60 to 127 in the buffer for good.
     - high
     - Each buffered unit carries its tag and element index. An element is accepted only with its
       samples, its matrix and its unit, and the accepted count is the smallest of the streams'
       counts. After a close on any stream the other streams stop waiting for it, and the surplus
       units and elements are taken and discarded.
     - ``top_apri_cut``, ``top_apri_early_last``, ``top_apri_late_last``, ``top_apri_overrun`` and
       their reduced counterparts, each followed by a good flagged job
   * - 26
     - An unflagged job ahead of a flagged one is faulted. Job 20 is unflagged and job 21 flagged,
       and job 21's a-priori beats come early. With one pointer over all jobs the a-priori stream's
       ingest job is 20, so job 21's first beat closes job 20 with code 11.
     - medium
     - Unflagged jobs are closed on the a-priori stream at submit, its ingest and next-job pointers
       range over flagged jobs only, and a beat with an unflagged job's tag is dropped and counted
       without a fault.
     - ``top_apri_mixed``, ``top_reduced_apri_mixed``
   * - 27
     - The posterior no longer fits the output byte. At C = 64 with La = +120 and a counter-
       hypothesis 190 LSB out, LD = 184, which saturates to 127 (LE = 7) or wraps to -72 on the
       first release's byte path.
     - medium
     - LD is held as a sign and an 8-bit magnitude up to C + abs(La) and LE is formed at 10 bits
       signed, then saturated to plus or minus C.
     - ``top_apri_large``, ``top_reduced_apri_large`` (clip 1 to 127, bytes of both signs), and the
       model's self-test of this case
   * - 28
     - The extrinsic accuracy target can pass without exercising the feature. At 20 dB with 64
       ports the counter-hypotheses lie thousands of LSBs out, so LE is plus or minus C in the RTL
       and the reference whatever the penalty logic does.
     - medium
     - The target is set at 4-layer 16-QAM at 0 dB and 2-layer 256-QAM at 5 dB with clip 127, the
       same a-priori bytes go to both sides, and the run reports the unclipped share.
     - ``make accuracy`` (unclipped share 0.589 and 0.682), ``top_accuracy_apri_16qam``,
       ``top_accuracy_apri_256qam`` and their reduced counterparts
   * - 29
     - A hog with flagged jobs never loads the engines. A stalled decoder gives no a-priori units,
       so the hog's flagged elements are never accepted and the isolation run measures an idle
       hog.
     - medium
     - The hog's a-priori units come from stored values at full rate, and the run fails unless the
       hog held its context quota and spent node expansions in the measured windows.
     - ``link_apri_isolation`` and ``link_reduced_apri_isolation`` in ``make link``
       (100,000-cycle windows), ``top_link_apri_isolation`` and
       ``top_reduced_link_apri_isolation`` (10,000-cycle windows)
   * - 30
     - The antenna bit cannot wait for a-priori units. Flagged job 20 has units buffered and its
       antenna bit is high. The source cuts job 20 with element 0 of flagged job 21, whose unit 0
       has not arrived. The bit was formed for job 20 from state one cycle old and the arriving
       beat's TVALID, TLAST and tenant, so element 0 enters without its unit. An exact bit would
       need the a-priori counts of three jobs.
     - high
     - The antenna bit keeps its rule, and an element of a flagged job waits in the antenna buffer
       for its unit as it waits for its group's matrix. The front-end bit keeps the plan's rule,
       because a beat of the next job there is a record header, which needs no unit.
     - ``top_apri_cut`` and the tenant-ready model, which checks every bit of every top-level test
   * - 31
     - The plan says a flagged element loads within max(4, n) cycles. An element followed by
       another for the same engine needs one gap cycle, so a flagged element occupies the load bus
       5 cycles at 4 layers and 9 at 8.
     - low
     - None in the RTL. The load bus still carries a flagged element every 5 cycles at 4 layers
       (76.8 M elements per second) against the 48 M of the throughput target, and the
       microarchitecture states the figure.
     - ``top_link_apri_throughput`` and ``top_reduced_link_apri_throughput`` (every job flagged,
       at least 48 M elements per second)
   * - 32
     - The plan selects class-2 bits by the provisional extrinsic magnitude in LSBs. A test on the
       quantized value differs from the first release's test in metric units: delta = (T - 0.4) v
       rounds to T, so an unflagged job, or a flagged one with zero a-priori, would select
       different bits.
     - medium
     - The test is made in metric units, ``abs(D - a v) < thr_radius``, which is the first
       release's test when a = 0.
     - ``top_apri_zero``, ``top_reduced_apri_zero``, and the model's self-test of 3,000 elements
       with zero a-priori against the unflagged search
   * - 33
     - Six back-to-back jobs of one to three elements on one tenant. The ingress held one prefetched
       next job per stream, and a close with that job not yet fetched started the fetch again and
       threw away the one in flight. The first beat of the job after a short job was dropped as an
       unknown tag, and the job closed early with code 8.
     - high
     - The jobs part reads every submitted job once and broadcasts it to every stream's tracker,
       which keeps a window of six upcoming jobs in flops and a list behind it. The next job is the
       ingest job in the cycle after a close. The specification drops the clause on the job after a
       closing job.
     - ``top_short_jobs_close``, ``top_short_jobs_random``, ``top_apri_close_next``,
       ``top_reduced_fe_close_next`` and their flagged and reduced counterparts
   * - 34
     - Job tag 0 completes, 255 malformed jobs take tags 1 to 255, and a job of three elements takes
       tag 0 again. The antenna and channel streams' closed positions did not move past malformed
       jobs, and the antenna buffer kept the old job's channel count, so two of the new job's
       elements were discarded after ELEMS_IN had counted them.
     - high
     - Every stream's closed position moves past malformed jobs, and the kept count is dropped when
       the antenna buffer empties.
     - ``top_tag_wrap_malformed``, ``top_tag_wrap_malformed_apri`` and their reduced counterparts
   * - 35
     - One layer of 64-QAM with R[0][0] = 80 and noise variance 4194. The center scale saturated at
       2^24 - 1, so the center of the imaginary part fell near symbol 2 while the minimum lay at 7,
       and the child order was not in increasing distance. Dropping the rest of the level pruned
       the ML leaf, and bit 5 took the wrong sign.
     - high
     - The center scale is a 19-bit mantissa and a 5-bit exponent, capped where every nonzero
       residual puts the center past the largest symbol.
     - ``top_reduced_weak_center_directed``, ``top_weak_layer_center_signs``,
       ``top_reduced_weak_layer_center_signs``, the model's weak-layer self-test against an
       exhaustive search, and the engine bench's weak layers
   * - 36
     - Every unit layout had input and output delays of a quarter period, so a path between two
       units could take three quarters in each. The synchronized reset drove every unit and the
       ready outputs as one untimed net, with recovery and removal checks off.
     - medium
     - Port budgets of half a period on each side with a promised output minimum, and one
       registered reset copy for each unit with recovery and removal timed in ``make sta`` and in
       every layout. Feedthroughs get a budget of their own, listed in the implementation
       document.
     - ``make sta`` and ``scripts/pnr_report.py``, which fail without the recovery and removal
       figures
   * - 37
     - Tag 1 waits for its a-priori unit while the leading stream closes tags 2 to 63, one of them
       malformed, with TLAST on their first beat, and then tag 64, which takes queue slot 0 again.
       The close records of slots 1 and 0 shared a bank address, and with an odd number of jobs
       without a record between them they also took the same bank, so tag 64's record overwrote
       tag 1's. Tag 1 was reported with tag 64's fault and accepted count.
     - high
     - A bank word holds the records of both slots of a pair in its two halves, written by mask, so
       every slot has a place of its own.
     - ``top_wrap_record_<stream>_<older|younger>_<one|three|even>`` with the antenna, channel,
       both and a-priori streams ahead, their reduced counterparts with the front-end and a-priori
       streams ahead, the ``top_wrap_lookup_*`` tests of the antenna buffer's channel-count
       lookup, and the read-back assertion of ``spt_ingress_jobs_checker``
   * - 38
     - Reduced build, one-group jobs of 1 layer of QPSK. Each job's first vector, or the next job's
       record header, arrives in the cycle before its record's record-done event, while the bit is
       low. The record had committed a cycle earlier, so the cancel did not stop it, and the front
       end wrote no release entry. After eight such closes the tenant had no R slot left.
     - high
     - The record commits in the cycle before its record-done event, so every earlier cancel stops
       it, and a close from the record-done cycle on releases the slot.
     - ``top_reduced_record_commit_close``, ``top_reduced_record_commit_cut``, their runs on
       tenant 2, and ``top_reduced_record_commit_sweep`` and ``top_reduced_record_commit_sweep_cut``
       over every offset from the last R row to the cycle after record-done
