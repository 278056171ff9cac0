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
share run, and case 24 while the exact rule of the tenant-ready bits was written.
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
       job in the cycle in which its group record commits. Neither a release entry nor a cancel
       was made, so the committed R slot stayed in use until a tenant reset.
     - medium
     - A group closed in the cycle of its record's commit gets a release entry for the new slot.
     - ``top_reduced_record_close``, which fails by the watchdog on the RTL before the fix
