# Spinetail-MIMO

Spinetail-MIMO is a soft-output MIMO detector for massive-array base-station receivers. It takes
64 receive ports and up to 8 spatial layers with QPSK to 256-QAM per layer, searches each resource
element with a max-log list sphere decoder and a repeated-tree search for the counter-hypotheses
that the list misses, and returns 8-bit LLRs. A job may also bring a-priori LLRs from its decoder and
then gets extrinsic LLRs back, for iterative detection and decoding. Four tenants share the block,
each with its own descriptor queue, buffers, engine-context quota and interrupt. Everything runs on
one 384 MHz clock.

```
 s_axis_ant  (512) -+                                              +-> m_axis_llr (128, TDEST = tenant)
 s_axis_chan (256) -+-> spt_ingress -> spt_qrd -> spt_rot -+        |
 s_axis_fe   (256) -+   (reduced build: straight to store) +-> spt_rstore -> load bus -> 16 x spt_engine -> spt_egress
 s_axis_apri (128) -+   (a-priori LLRs of flagged jobs, both builds)
 s_axil -> spt_csr <-> spt_desc                               spt_sched (DRR, reorder entries, engine choice)
```

Both builds contain every feature of the requirements' first release and pass their test lists except
the listed known issues. The release criteria are not yet met, so this is not a release. Still
missing are a passing `make pnr` for every unit or part (seventeen units and parts passed
under the earlier port budgets; under the current ones `spt_csr`, `spt_ingress_track`,
`spt_ingress_jobs`, `spt_ingress_rec` and `spt_lvlconst` pass, `spt_desc` fails in global routing,
and the rest were not run), a layout of the rotation's Q buffer part,
whose write and read pins miss hold before layout, and CI within half an hour. Known issues lists each.

## Builds

| Top | Inputs | Front end |
| --- | --- | --- |
| `spt_top_array` | antenna samples (512-bit) and channel estimates (256-bit) | sorted regularized QR and rotation in the block |
| `spt_top_reduced` | per-group R and rotated vectors (256-bit) | external linear front end |

From the store onward the two builds are identical. Both have a 32-bit AXI4-Lite control port, a
128-bit LLR stream with the tenant in TDEST, and one interrupt per tenant. `spt_engine` wraps one
`spt_tse` with its `spt_rts` and `spt_llr`.

## Features

- Sorted MMSE QR with an unbiased tree metric, so the search finds the exact max-log ML result.
- 16 tree-search engines, each with a six-stage partial-distance pipeline over eight element
  contexts, a list of up to 16 leaves and a constrained repeated-tree search of up to 16 bits.
- A node budget per element, enforced exactly, with the exhausted flag on the output.
- Soft-input detection: a job with DESC_FLAGS.APRI set takes one a-priori unit per element on
  `s_axis_apri`, in the output's byte order and scale, adds the a-priori penalty to every tree
  metric and returns extrinsic LLRs. A job without the flag gives the first release's bytes.
- Per-tenant isolation: static buffer partitions, deficit round robin in engine cycles charged as
  nodes are spent, per-tenant context quotas, per-tenant output flow control and tenant reset.
- Bit-exact C++ transaction-level model and a floating-point NumPy reference with exhaustive max-log
  search.

The interface specification (`doc/interface.rst`) gives the ports, registers and every numeric rule,
`doc/microarchitecture.rst` the units, `doc/verification.rst` the test plan, `doc/design_review.rst`
the review of the plan, and `doc/implementation.rst` synthesis, timing, layout and netlist
simulation. `sw/spt_regs.h` is the register header.

## Running

```
make lint                        # Verilator -Wall and slang on each build
make elab                        # Yosys read_slang, no latch, loop, undriven or multiply driven net
make test VARIANT=array          # unit and top-level tests, closing with "N passed, N failed"
make test VARIANT=reduced
make formal                      # SymbiYosys proofs of the share bound and the reorder buffers
make mutants                     # one-line RTL faults from dv/mutants/mutants.tsv, each on a copy
make coverage                    # line and branch coverage of rtl/ and the test plan's cover points
make accuracy                    # bit-exact model against exhaustive max-log, 20,000 elements a condition
make link                        # long link runs of both builds: LDPC block errors, soft pass, hog
make synth DESIGN=spt_top_array  # full-size netlist around the engine, QR and rotation netlists
make sta DESIGN=spt_top_array    # setup and hold at WC and BC, before layout
make pnr DESIGN=spt_desc         # layout of one unit, read by scripts/pnr_report.py
make netsim-synth && make netsim # the reduced build at one engine, from X in Icarus
.ci/run                          # what CI runs
```

The harness runs the requirements' scenario directly:

```
make harness VARIANT=array
./obj_dir/spt_harness --variant=array --tenants=4 --layers=4 --qam=64,64,64,64 --snr-db=20 --budget=128 --seed=11
```

`.ci/run` runs lint, elab, formal, both test lists on harnesses built with coverage, the mutants and
the coverage merge side by side. The two lists run as one `make test VARIANT="array reduced"` in five
of the eight slots, longest tests first, and the mutants take the other three. A mutant starts as
soon as the list line that builds its unit or harness has ended, so that its own build hits the
compiler cache, and its baseline is that list's result. Every generated file includes the model's
root header, so a mutant that changes it misses the cache in every file, and its copy is then
compiled without optimization. When the last mutant ends the lists take its slots, and when the
lists end the mutants take theirs. The CI time is under Known issues.

## Results

Clock figures assume 384 MHz. Figures of the test lists come from the last complete `.ci/run`
(commit 2642bef), on harnesses built with coverage.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Aggregate rate at the throughput condition (4 layers, 64-QAM, 20 dB, budget 128, L = 8, K = 15, four tenants backlogged) | at least 48 M elements/s | 60.0 M elements/s; reduced build 59.7 M | `make test` (`top_throughput`, `top_reduced_throughput`) |
| Engine utilization at that condition | at least 85 % | 88.8 % (mean 90.9 nodes); reduced build 88.8 % (mean 91.4) | the same |
| Rate at 8 layers, QPSK and 16-QAM, L = 1, K = 0, four tenants backlogged | at least 45 M elements/s | 48.0 M for both (the rotation's 8 cycles an element); reduced build 54.9 M for both (7 load beats an element) | `make test` (`top_throughput_8_qpsk`, `top_throughput_8_16qam` and their reduced counterparts) |
| Worst share of a tenant beside a stalled hog, 100,000-cycle windows | at least 0.95 of its weighted share | 1.000; reduced build 1.000 | `make test` (`top_isolation`, `top_reduced_isolation`) |
| Job latency beside the stalled hog against the hog idle | at most 1.10 | 1.005 to 1.013; reduced build 1.027 to 1.031 | the same |
| The requirements' hog run (`--budget=128 --hog=0`), hog stalled with its 256 reorder entries taken | share at least 0.95, latency at most 1.10 | reorder buffer full in every window, worst share 1.333, latency 0.976 to 0.989; reduced build 1.333, 1.000 to 1.004 | `make test` (`top_requirements_hog_isolation`, `top_reduced_requirements_hog_isolation`) |
| Worst share with one tenant at budget 65,536, then 128 | at least 0.95 | 1.000; reduced build 1.000 | `make test` (`top_charge_spent`, `top_reduced_charge_spent`) |
| Worst share of an 8-layer and a 4-layer tenant | at least 0.95 | 1.000; reduced build 1.000 | `make test` (`top_mixed_layers`, `top_reduced_mixed_layers`) |
| Worst share of a tenant reset and reconfigured to CTX_QUOTA 96, 25,000-cycle windows in which every tenant contends | at least 0.95 | 0.987 in 20 windows; reduced build 0.987 in 20 (at CTX_QUOTA 64 no window can be judged, known issue) | `make test` (`top_tenant_reconfig_large_quota`, `top_reduced_tenant_reconfig_large_quota`) |
| Job latency of a newly active tenant beside one that holds its full context quota | at most 1.10 | 1.005 | `make test VARIANT=array` (`top_no_lending`) |
| LLRs within 1 LSB of exhaustive max-log, unlimited budget, L = K = 16, 20,000 elements a condition | at least 99 % of bits | 100 % at every condition | `make accuracy` (bit-exact model) |
| LDPC block errors from the RTL's LLRs on the link, 4-layer 16-QAM at -7.75 dB, budget 2^20 - 1, L = K = 16, 512 blocks of the rate-1/2 code a build | at most 10 % plus two blocks above the floating-point exhaustive max-log detector, each tenant | 69 against 69 (13.5 %); reduced build 59 against 59 (11.5 %); at budget 128, 461 and 445 | `make link` (`link_bler`, `link_reduced_bler`) |
| Rate driven from the link, 4 layers, 64-QAM, 20 dB, budget 128, four tenants backlogged, the LDPC decoder models as the only output back-pressure | at least 48 M elements/s | 60.2 M elements/s at 88.9 % utilization; reduced build 60.0 M at 88.8 % | `make test` (`top_link_throughput`, `top_reduced_link_throughput`) |
| Share beside a hog from the link (rank-deficient channel at 0 dB, its decoder stalled), 100,000-cycle windows | at least 0.95, latency at most 1.10 | worst share 1.333, latency 0.975 to 0.991, hog's reorder buffer full in 24 of 24 windows; reduced build 1.333, 0.993 to 1.000, 25 of 25 | `make link` (`link_isolation`, `link_reduced_isolation`); `make test` runs the same at 10,000-cycle windows |
| Rate at the throughput condition with every job flagged, its a-priori LLRs the extrinsic bytes of the LDPC decoder's pass over the same blocks | at least 48 M elements/s | 60.0 M elements/s at 88.3 % utilization, mean 90.4 nodes; reduced build 59.5 M at 88.1 %, mean 90.9 | `make test` (`top_link_apri_throughput`, `top_reduced_link_apri_throughput`) |
| Share and latency beside a stalled hog with flagged jobs at budget 2^20 - 1, its a-priori units sent at full rate, 100,000-cycle windows | share at least 0.95, latency at most 1.10, the hog at its context quota and spending nodes in every window | worst share 1.000 in 27 windows, latency 1.006 to 1.014, hog at 32 contexts in every read and at least 382,819 nodes a window; reduced build 1.000 in 29, 1.024 to 1.030, at least 381,970 | `make link` (`link_apri_isolation`, `link_reduced_apri_isolation`); `make test` runs the same at 10,000-cycle windows |
| Block errors of a second, soft-input pass with the decoder's extrinsic LLRs as a-priori LLRs, 4-layer 64-QAM at -3.75 dB, budget 2^20 - 1, L = K = 16, 192 blocks of the rate-1/2 code a build | fewer than the first pass, whose rate lies from 10 % to 50 % | 47 (24.5 %) to 8 (4.2 %); reduced build 52 (27.1 %) to 11 (5.7 %) | `make link` (`link_soft`, `link_reduced_soft`); `make test` runs 48 blocks at 2-layer 64-QAM and -4.75 dB, 13 to 11 and 14 to 11 (`top_link_soft`, `top_reduced_link_soft`) |
| Front-end share of the QR, weights 2 and 1, 100,000-cycle windows in which both tenants are backlogged at the QR | at least 0.95 of the weighted share | worst 0.990 in 95 windows, every one backlogged | `make test VARIANT=array` (`top_frontend_share_qr`) |
| Input tenant-ready bits against a model of the specification's rule, every cycle of every top-level test | no difference | no difference in any passing test; every case of the rule reached in the two directed tests, and a copy without the arriving-beat term caught (m36) | `make test` (every `top_` test, and `top_ready_bits`, `top_reduced_ready_bits` for every case of the rule) |
| Hard decision equal to exhaustive ML, 4-layer 16-QAM, 15 dB, budget 128 | at least 99.5 % | 100 % | `make accuracy` (bit-exact model) |
| LLRs of each build within 1 LSB of exhaustive max-log, 1,024 elements each of 4-layer 16-QAM at 0 dB and 2-layer 256-QAM at 5 dB | at least 99 % of bits | 100 % in every run, largest error 1 LSB | `make test` (`top_accuracy_16qam`, `top_accuracy_256qam` and their reduced counterparts) |
| Hard decision equal to exhaustive ML at the default budget, read from the LLR signs | at least 99.5 % | 100 % of 2,048 elements in each build | `make test` (`top_accuracy_default_budget`, `top_reduced_accuracy_default_budget`) |
| Extrinsic LLRs of flagged jobs within 1 LSB of the floating-point exhaustive max-log extrinsic, budget 2^20 - 1, L = K = 16, clip 127, a-priori LLRs at a mutual information of 0.5, 20,000 elements each of 4-layer 16-QAM at 0 dB and 2-layer 256-QAM at 5 dB | at least 99 % of bits | 100 % at both conditions; unclipped extrinsic bytes 58.9 % and 68.2 % | `make accuracy` (bit-exact model) |
| The same through each build, 1,024 elements a condition | at least 99 % of bits | 100 % in all four runs, largest error 1 LSB; unclipped 60.4 % and 68.2 % (array), 59.0 % and 67.7 % (reduced) | `make test` (`top_accuracy_apri_16qam`, `top_accuracy_apri_256qam` and their reduced counterparts) |
| QR from group start to last write, 64 x 4 and 64 x 8 | at most 200 and 640 cycles | 187 and 471 cycles, seeds 1 to 4 | `make unit UNIT=spt_qrd SEEDS="1 2 3 4"` |
| Rotation interval at n layers | every 4 cycles at 4 layers, every 8 at 8 | max(4, n) cycles at every n | `make unit UNIT=spt_rot` |
| Line and branch-arm coverage of `rtl/` over both builds' top-level tests | at least 90 %, every cover point hit | lines 99.5 %, branch arms 98.0 %, 42 of 42 cover points, and every checker cover point hit | `make coverage-merge` in `.ci/run` (commit feb1ab7) |
| Mutants (35 drawn one-line faults and nine placed by hand) | every one killed, proved equivalent or waived (at most two) | 42 killed, 1 proved equivalent by eqy (m06), 1 waived (m51, an enable of data flops that every reader takes only with their valid bit), as `dv/mutants/mutants.tsv` records them. m54 is placed on the bank of a cycle's second close record and is killed by `top_reduced_double_close_fe`, m55 on the half of a bank word that a close record takes (killed by `top_bringup`) and m56 on the cycle of a group record's commit (killed by `top_reduced_record_commit_close`) | `make mutants` in `.ci/run`; `python3 dv/mutants/run.py --units ingress m54 m55 m56 m51` |
| Timing of `spt_engine`, netlist without wires, RTL of commit 14998cb (the engine's RTL on this landing) | no negative slack at 384 MHz at WC and BC, and at least 260 ps of setup slack at WC | setup +302.2 ps (WC, into the product register of `spt_rts_apri`) and +946.9 ps (BC, from an input port), hold +11.1 ps (WC) and +8.1 ps (BC), recovery +1317.8 ps (WC) and +1309.2 ps (BC), removal +16.8 ps (WC) and +8.1 ps (BC), 306,565 cells; +232.7 ps (WC) on commit ff56248, +283.7 ps on commit f6aaeef and +335.5 ps on commit 3323385 | `make synth DESIGN=spt_engine`, `make sta DESIGN=spt_engine` |
| Timing of `spt_qrd` alone, RTL of commit 14998cb (the level constants changed after it only in the form of a struct) | the same | setup +165.7 ps (WC, from the weight bits of `cfg_i` to the quantum credit of the QR's arbiter, below the 260 ps margin, known issue) and +497.5 ps (BC), hold +2.2 ps (WC) and +8.5 ps (BC), recovery +1314.5 ps (WC) and +1309.0 ps (BC), removal +2.2 ps (WC) and +19.2 ps (BC), 545,549 cells; +309.7 ps (WC) on commit 95ba67d under the quarter-period port budgets | `make synth DESIGN=spt_qrd`, `make sta DESIGN=spt_qrd` |
| Timing of `spt_rot` alone, RTL of commit 8c6a6af (the rotation's RTL on this landing) | at least 260 ps of setup slack at WC, hold met at BC | fails: setup -31.9 ps (WC, one endpoint, from the tag of `ing_rot_elem_i` through the head classification, the request and the round-robin pick into a deficit of the arbiter, known issue) and +581.2 ps (BC), hold +2.2 ps (WC) and -1.9 ps (BC, at the Q buffer write-data pins, known issue), recovery +1314.5 ps (WC) and +1309.0 ps (BC), removal +2.2 ps (WC) and +19.2 ps (BC), 535,998 cells; -53.1 ps (WC) with -1,049.5 ps in all on commit 14998cb, before the arbiter formed its charged deficits ahead of the late charge bit, and +343.6 ps (WC) on commit 95ba67d under the quarter-period port budgets | `make synth DESIGN=spt_rot`, `make sta DESIGN=spt_rot` |
| Timing of `spt_top_reduced` with 16 engine models, RTL of commit 5d0df28 (the engine netlist of commit 14998cb, whose engine RTL is the same) | no negative slack at 384 MHz at WC and BC | fails: setup -446.4 ps (WC, from `s_axis_fe_tuser` to the store's slot count, with the block's own inputs at half a period, known issue) and +481.7 ps (BC), hold -20.0 ps (WC and BC, at the write-address pins of the front end's row RAM, straight from the input ports), recovery +1317.8 ps (WC) and +1309.2 ps (BC), removal +16.8 ps (WC) and +8.1 ps (BC), 272,312 cells with the engines as black boxes. The paths from a flop to a flop of the top's own netlist meet both checks, with +230.5 ps of setup at WC and +1.4 ps of hold at BC, by an OpenSTA query on the same netlist and constraints that is not kept in the tree | `make synth DESIGN=spt_top_reduced SYN_KEEP_UNITS=1`, `make sta DESIGN=spt_top_reduced` |
| Timing of `spt_top_array` with the engine, QR and rotation models, RTL of commit 5d0df28 (engine and QR netlists of commit 14998cb, rotation netlist of commit 8c6a6af, and the same figures with the rotation of 14998cb) | no negative slack at 384 MHz at WC and BC | fails: setup -49.0 ps (WC, from the current-job fields of the a-priori tracker to the output `apri_tenant_ready`, five endpoints with -155.0 ps in all, known issue) and +600.9 ps (BC), hold +11.1 ps (WC) and +1.4 ps (BC, at the write-data pins of the store's a-priori RAM), recovery +1317.8 ps (WC) and +1309.2 ps (BC), removal +16.8 ps (WC) and +19.1 ps (BC), 283,342 cells with the three units as black boxes. The paths from a flop to a flop of the top's own netlist meet setup with +35.4 ps at WC (into the ingress's a-priori block) and hold with +1.4 ps at BC, by an OpenSTA query with the rotation of 14998cb that is not kept in the tree. The hold miss at the Q buffer write pins lies inside the rotation's model and is not seen here | `make synth DESIGN=spt_top_array SYN_KEEP_UNITS=1`, `make sta DESIGN=spt_top_array` |
| The reduced build at one engine, synthesized, from X in Icarus, RTL and engine netlist of commit 14998cb | leaves reset with every control output known, and replays top-level tests as the RTL ran them | passes: every control output known in all 275 cycles after reset, and every output as in the RTL and every beat as in the model in four replays: the default `NETSIM_TEST` (2,664 cycles, 64 beats), the flagged test (`--apri=uniform`, 2,665 cycles, 64 beats), `--test=short_jobs_close --apri=gaussian` (789 cycles, 10 beats, five closes followed at once by the next job on each of the front-end and a-priori streams) and `--test=tag_wrap_malformed` (10,314 cycles, 4 beats). The one-hot picks of the job tracking (commit 6baed7c) came later and were not simulated as a netlist | `make netsim-synth SYN_KEEP_UNITS=1`, then `make netsim` with each `NETSIM_TEST` (`doc/implementation.rst`) |
| Layout under the half-period port budgets, with recovery and removal | every net routed, no DRC violation, no negative slack at WC and BC | passes for `spt_csr` (RTL of commit 0111418: setup +246.59 ps WC, +429.93 ps BC, hold +36.09 ps WC, +22.47 ps BC, recovery +726.25 ps WC, +1005.69 ps BC, removal +52.58 ps WC, +51.92 ps BC, 17,286 cells), `spt_ingress_track` (commit 14998cb: setup +275.84 ps WC, +786.00 ps BC, hold +41.42 ps WC, +9.74 ps BC, recovery +957.54 ps WC, +1127.69 ps BC, removal +41.42 ps WC, +40.38 ps BC, 15,286 cells and 2 macros), `spt_ingress_jobs` (commit 1c72a8b: setup +101.75 ps WC, +394.50 ps BC, hold +28.79 ps WC, +25.18 ps BC, recovery +846.75 ps WC, +1055.54 ps BC, removal +39.50 ps WC, +42.34 ps BC, 21,751 cells and 24 macros), `spt_ingress_rec` (commit 483525c: setup +299.31 ps WC, +557.53 ps BC, hold +26.90 ps WC, +2.23 ps BC, recovery +1101.67 ps WC, +1188.82 ps BC, removal +49.62 ps WC, +43.35 ps BC, 37,867 cells and 6 macros) and `spt_lvlconst` (commit 5d0df28: setup +676.85 ps WC, +1121.27 ps BC, hold +42.65 ps WC, +30.10 ps BC, recovery +1045.32 ps WC, +1154.87 ps BC, removal +42.65 ps WC, +34.38 ps BC, 30,958 cells), each with 0 DRC violations and 0 unrouted nets. `spt_desc` failed global routing with 118 overflows on its second attempt, and neither layout of `spt_rot_qbuf` finished detailed routing (known issues). No other unit or part was laid out under these budgets | `make pnr DESIGN=<unit or part>`, read by `scripts/pnr_report.py` |
| Layout of each unit, under the earlier quarter-period port budgets and on earlier RTL | every net routed, no DRC violation, no negative slack at WC and BC | passes for `spt_desc`, `spt_tse_load`, `spt_sched`, `spt_llr`, `spt_ingress_jobs`, `spt_csr` (setup +954.0 ps WC, +1142.3 ps BC, hold +81.9 ps WC, +36.8 ps BC), `spt_ingress_chan` (setup +49.7 ps WC, +721.8 ps BC, hold +79.0 ps WC, +15.7 ps BC, RTL of commit 95ba67d), `spt_ingress_track` (setup +417.8 ps WC, +1175.7 ps BC, hold +78.8 ps WC, +35.7 ps BC, RTL of commit 95ba67d), `spt_rts_seq` (setup +420.4 ps WC, +880.5 ps BC, hold +82.5 ps WC, +37.2 ps BC, RTL of commit 83d61aa), `spt_rts_row` (setup +289.6 ps WC, +841.2 ps BC, hold +109.5 ps WC, +54.8 ps BC, 27,425 cells, RTL of commit e71c135), `spt_rts_apri` (setup +136.0 ps WC, +1093.4 ps BC, hold +76.4 ps WC, +37.7 ps BC, 23,392 cells, RTL of commit 5ea1bd6; both parts changed afterwards by the registered class-2 layer of the search's working row, which was not laid out) and `spt_rot_arb` (setup +883.0 ps WC, +1109.1 ps BC, hold +131.7 ps WC, +59.3 ps BC, 954 cells, RTL of commit e047a78), `spt_qrd_arb` (setup +1189.4 ps WC, +1602.4 ps BC, hold +96.8 ps WC, +43.5 ps BC, 3,342 cells, RTL of commit e047a78), `spt_qrd_sqrt` (setup +767.4 ps WC, +1722.0 ps BC, hold +95.8 ps WC, +46.7 ps BC, 10,479 cells), `spt_qrd_seq` (setup +483.0 ps WC, +1004.7 ps BC, hold +82.5 ps WC, +36.0 ps BC, 16,693 cells), `spt_qrd_out` (setup +1151.2 ps WC, +1568.8 ps BC, hold +80.0 ps WC, +43.1 ps BC, 21,770 cells; these three on the RTL of commit f6aaeef, which is this landing's RTL for them), `spt_tse_list` (setup +103.00 ps WC, +1066.99 ps BC, hold +29.63 ps WC, +37.87 ps BC, 0 DRC violations, 0 unrouted nets, `make pnr DESIGN=spt_tse_list` on the RTL of commit 65e70b0); the others fail or were not finished (known issue) | `make pnr DESIGN=<unit or part>`, read by `scripts/pnr_report.py` |

The three rows of flagged jobs on the link were measured by the list lines and `make link` lines on
harnesses built without coverage, not by `.ci/run`.

Synthesis, timing per unit, layout and netlist simulation are described in `doc/implementation.rst`.

## Known issues

Failing tests stay in the suite and are listed in `dv/tests/known_issues.list`, which the test
runner reads.

| Item | Reason |
| --- | --- |
| `top_frontend_share` fails | Judged per unit at each unit's refills, as the specification states the share, no 100,000-cycle window is backlogged at either unit, because its 4-layer tenant (G = 32) is limited by the QR and its 8-layer tenant by the rotation. `top_frontend_share_qr` judges the QR (worst 0.990 of the weighted share) and `top_frontend_share_rotation` the rotation (1.000), and both pass. |
| `top_vector_credit` fails | With the reset quotas the 1-layer victim's vector queue never fills, so no read finds its writer out of credit. `top_vector_credit_small_quota` reaches that state and passes. |
| `top_reduced_vector_credit_small_quota` fails | 24 of the 32 required reads find the writer out of credit, because the front-end source refills the victim's queue more slowly than the rotation. `top_reduced_vector_credit` passes with 45. |
| `top_tenant_reconfig` and `top_reduced_tenant_reconfig` fail | The reconfigured tenant holds its whole quota of 64 contexts at a refill in every window, so by the specification it is not contending and no window can be judged. With a quota of 96, `top_tenant_reconfig_large_quota` and `top_reduced_tenant_reconfig_large_quota` judge 20 windows each and pass. `top_reduced_tenant_reconfig` passed while every window was judged. |
| Q buffer hold not shown by a routed layout | The Q buffer macros of `spt_rot` are written from a register in the part `spt_rot_qbuf`, which is laid out with them. Before layout the register misses hold at the write-data pins at BC by 1.9 ps (`make sta DESIGN=spt_rot`), and the read-address inputs by 20.0 ps against the 30 ps input minimum, so `make sta` of `spt_rot` and `spt_rot_qbuf` fails. Two layouts of the part met hold after clock-tree synthesis (+19.9 ps at BC, 5,075 hold buffers at 1,084 endpoints) and after global routing (+19.9 ps at BC and +39.9 ps at WC, setup +380.7 ps at WC, no overflow, 782 more hold buffers), but neither has a routed result: the first was stopped in the second pass of detailed routing for lack of time, and the second (`make pnr DESIGN=spt_rot_qbuf` on commit 14998cb) was killed by the kernel for lack of memory at 15.3 GB in its first pass. The part is listed after these two attempts. |
| Layout incomplete | `spt_rstore` now passes clock-tree synthesis with hold met (+20.0 ps at BC, setup +211.4 ps at WC) once its macros have rows and a leaf buffer each, but its hold repair still adds 7,463 buffers, because the last level of the macro clock tree fans out along the die edge and its slot write port runs straight from input pins to the macros. Its layout was not finished. `spt_egress`, with the store's macro and clock settings, ends global routing with no overflow, setup +4.05 ps at WC and hold +15.78 ps at BC, but its detailed router was killed for lack of memory (24.4 GB) at 10 % of its first pass, on its second layout. `spt_ingress_ant` is laid out by an element-table part (37,607 cells) and a stream part (19,806 cells with 32 macros). The first layout of the stream part (`make pnr DESIGN=spt_ingress_ant_stream` on commit 5ea1bd6) stopped in clock-tree synthesis: 2,971 endpoints missed hold, because its 32 macros and its input register are written straight from its pins, and the repair reached the resizer's buffer cap after 5,914 buffers. Its second layout, with the store's halo, clock pin and hold-repair settings (commit e047a78), stopped in macro placement, because with the wider halo its 32 macros take 24,497 of the 28,787 um^2 of the core at 40 % (`MPL-0003`), so it is listed after two attempts with no timing figure; a third would need the store's 25 % utilization as well. The table part was laid out twice, and both runs were stopped by hand in detailed routing. At 40 % utilization (commit 5ea1bd6) the repair after global routing left setup at -28.0 ps at WC on `apri_accepted_o`, and the first routing pass reached 80 % with 7,795 violations at 10.9 GB. At 25 % (commit 1fadd83) the same repair left -166.9 ps at the same port. The accepted a-priori count is formed from the table's inputs through a population count to that port within the cycle, and the stream part adds it to its element-in count in the same cycle, so the path spends both parts' port budgets. The part is listed after two attempts, with -28.0 ps before detailed routing as its best figure. |
| Units past the layout size | `spt_tse` is laid out by five parts: `spt_tse_list` (43,339 cells, laid out whole in 1 h 49 min with a peak of 13.3 GB) and `spt_tse_load` pass, `spt_tse_ctx` (the context state, issue, write-back and row RAMs, 40,163 cells with 26 macros, 0.4 % over the size) and `spt_tse_apri` (29,859 cells, at 22 % utilization for its 5,222 pins) are not laid out, and `spt_tse_pd` is cut into `spt_tse_pd_terms` (38,698 cells, setup +505.7 ps at WC with the quarter-period port delays of a part, `make sta DESIGN=spt_tse_pd_terms`) and `spt_tse_pd_child` (24,259 cells), neither laid out, so `PNR_OVERSIZE` is empty but `make pnr DESIGN=spt_tse` has not been run to its end. `spt_qrd` and `spt_rot` are laid out by their parts (`PNR_PARTS_spt_qrd`, `PNR_PARTS_spt_rot`), `spt_rot_mac`, `spt_qrd_lanes` and `spt_qrd_pivot` at 4, 2 and 3 lanes (`PNR_PARAMS_<part>` in `syn/config.mk`). Every part synthesizes under the size, `spt_qrd_load` (38,699 cells) and `spt_qrd_pivot` (38,514) within 4 % of it (`make synth DESIGN=<part>`), and the Results give the layouts that ran. The own logic of `spt_rot` outside its parts (37,509 cells and 32 macros: the Q buffer RAM, the two y buffers and each tenant's buffer state) and of `spt_qrd` (6,692 cells, 24 macros) is synthesized (`make synth-glue`) but not laid out, as for every unit cut into parts. `spt_rts` (87,344 cells whole) is cut into four parts of 14,457 to 25,767 cells, and its own logic (14,796 cells, mostly the selection of the context's a-priori block and of the chosen bit's lambda) is not laid out. |
| `spt_engine` setup margin moves with the mapping | The engine meets its 260 ps margin with +302.2 ps at WC on this landing's RTL (commit 14998cb), but missed it with +232.7 ps on commit ff56248, which differs only in the reset copies of its units, on the path from the search sequencer's a-priori bit register into the reach register of `spt_rts_apri`. It met the margin with +283.7 ps on commit f6aaeef and +335.5 ps on commit 3323385 before the prefix adder was written in vector form, but on commit e0b9edb, which differs only in the form of two adders that are on none of its worst paths, it had +255.3 ps, and a split of `spt_tse_ctx` into two parts, equal to it by a Yosys equivalence check, gave +217.0 ps on the energy terms of `spt_tse_pd_terms`, whose RTL it did not change. The products of the first partial-distance stage are now sums of decoded signed shifts in an explicit carry-save tree and the later adds use a prefix adder, because the generic mapping (`SYNTH_ARGS=-noabc`) turned `*` and plain `+` into structures whose depth changed with unrelated RTL. Paths that still use plain operators move by up to about 130 ps between netlists in which their own RTL did not change (`spt_llr` gave +358.2, +223.9 and +324.7 ps on three netlists of unchanged RTL, and the a-priori products of `spt_rts_apri` +222.5 to +362.8 ps), so a later change elsewhere can take the engine under the margin again. |
| Soft-input pass at a small budget | When an element exhausts its budget, a bit without a counter-hypothesis gets LD of C + abs(a) with the ML bit's sign, so LE is plus or minus C in the direction the a-priori already favoured. In the bit-exact model at 4-layer 64-QAM, 0 dB, L = 8, K = 15, a second, soft-input link pass counted 137 block errors of 768 against 44 in the first. The rule follows the specification; the soft-input targets are met at the unlimited budget. |
| Netlist simulation is partial | The netlist simulated is the reduced build at one engine on commit 14998cb (Results). The job tracking's one-hot picks, its two close-record banks a stream with a slot pair's records in the halves of a word, and the record writer's commit in the cycle before record-done came later and were not simulated as a netlist (the picks were shown equal to the search they replaced by a Yosys equivalence check that is not kept). The default `NETSIM_TEST` has no flagged job, and the flagged, short-job and tag-wrap replays are named on the command line. Icarus replays about 3 to 5 cycles a second, so a test much past 10,000 cycles is out of reach (a replay of `top_reduced_apri_mixed`, 40,501 cycles, was stopped after 75 minutes). The replays show the netlist equal to the RTL on tests that the RTL passes. The full-size reduced build is too large to simulate here, and the array build, the Q buffer part among it, has no netlist simulation. |
| The array top misses setup at its a-priori ready outputs | `make sta DESIGN=spt_top_array` misses setup at WC by 49.0 ps at `apri_tenant_ready`, whose bits are formed within the cycle from the a-priori tracker's current-job fields through the room count of the a-priori buffer, against an output budget of half a period. No mend was tried. `flush_q` of `spt_csr` still drives about 600 loads through one chain of buffers (about 600 ps before layout), and wires will add to every path through it. The hold at BC is +1.4 ps at the store's a-priori RAM write-data pins, driven from a store flop with no logic between. |
| Reset ends seen through `irq` | `top_apri_reset_end` finds the cycle in which a tenant reset ends from the fall of `irq`, because no port shows it. A design that delayed both the end of the reset and the clearing of the interrupt registers by the same number of cycles would pass. While the test waits for that cycle it holds every tenant's output and the other tenants' a-priori beats for about 35 cycles. A beat of the next job that is also an overrun is tested on every input stream (`top_apri_next_overrun`, `top_antenna_next_overrun`, `top_channel_next_overrun`, `top_reduced_frontend_next_overrun`). The array tests set each case up by the count of released units that the ready model takes from the design's release probes, and the front-end stall case reaches a record header, so an overrun in the vector phase with no credit left is not tested. |
| Flops without reset that move internal timing | A lookup of a stale tag by the antenna buffer made the cycle count of `top_chan_far_ahead` depend on the random initial values. It is fixed, and `top_chan_far_ahead` repeats its run with a second set of initial values and requires the same ports in every cycle, and so the same cycle count. In a trace of that test under three sets of initial values, `lend_ok_q` of the scheduler had no reset and is now reset. `live_hit` of the antenna buffer, `head_stale` of the rotation and the a-priori bit of the store's head entry still differ, only while their valid bits are low, and a checker assertion now fails if one of them is used then. `charge_q` of the scheduler and `head_apri_q` of the antenna buffer are loaded every cycle, also from an empty head, and checker assertions fail if an issue charges a head that was not valid or if the a-priori bit decides an offer while the head is not valid (each shown to fail on a planted copy). `head_group_q` of the antenna buffer is loaded the same way, and its uses sit behind the same valid bits, but it has no assertion of its own. Six lines of the array list and five of the reduced list compare every output port in every cycle under two sets of initial values, and all pass, but they see only ports. The data fields of the outputs differ while their VALID is low, which AXI allows, so they are compared only while VALID is high. |
| Paths across layout parts | The parts of `spt_rts`, `spt_ingress_ant`, `spt_tse`, `spt_tse_pd`, `spt_qrd` and `spt_rot` keep every register where it was, so some paths leave a part and come back within one cycle or cross two parts (the a-priori part's layer choice into the working row and back, the antenna buffer's head read into the element table and back, the row RAM read of `spt_tse_ctx` into the first partial-distance stage). Each part alone sees half of the period at each port, and each combinational path between its ports a quarter of the period of its own (the Spinetail-MIMO implementation lists them under Port budgets), so these paths are checked only when the whole unit or top is timed. The element-table part of the antenna buffer (37,607 cells) is 6 % under the size at which a unit is laid out whole. |
| Reduced lane counts tested only per part | `unit_spt_rot_mac`, `unit_spt_qrd_lanes` and `unit_spt_qrd_pivot` run each part at its reduced and its shipped lane count against a model written from the specification's numeric rules, but `spt_qrd` and `spt_rot` as units run only at the shipped count. The pivot bench never sends a norm chunk in the cycle of a q-pass chunk, nor writes the chunk being read in that cycle, an ordering taken from the microarchitecture and not checked against `spt_qrd_seq`. The pivot part stores its input column while in reset, which is harmless in `spt_qrd` because the source of that input is reset too. |
| Job tracking, record writer and level constants under the margin or before layout | `make sta` of `spt_ingress_jobs` fails before layout (commit 1c72a8b) at the write-mask pins of its record macros, -6,750.9 ps at WC, because synthesis leaves the net from each bank's half select to its 92 mask pins unbuffered; its layout buffers the net and meets setup (Results). Outside those pins the worst path at WC has +236.4 ps, 23.6 ps under the margin, at a read-address pin of the lookup stream's macros, by an OpenSTA query that is not kept in the tree. `make sta DESIGN=spt_ingress_rec` (commit 483525c) meets setup (+397.0 ps at WC) and fails hold before layout by 20.0 ps at the write pins of its row RAM macros, which take the front end's row writes straight from the ports. The record commit stays gated by the front end's cancel of the same cycle, a path of a quarter period from `record_cancel_i` (a feedthrough); a register on that cancel would bring back a kept R slot, because the front end counts a close in the commit cycle as a cancel. `make sta DESIGN=spt_ingress_track` fails hold before layout at the 126 write pins of its list macros, which take the learn inputs straight from the ports (-20.0 ps against the 30 ps input minimum and the macro's 50 ps hold time); its layout meets hold there (Results). The reduced build's front-end tracker keeps whole queue entries, about 6,500 flops and two RAM banks of 128 x 271 bits by count of the RTL, and is neither synthesized alone nor laid out, because layouts take the array build's file list. |
| Window refill at two closes a cycle not aimed at | The tracker refills one tenant's window a cycle, two jobs at most, round-robin over the tenants with room. `top_first_beat_at_8` sends a job's first beat exactly 8 cycles after its SUBMIT answer on every stream, after a close of the job before it from 2 cycles before that answer to the cycle before the beat. The `top_short_jobs_four_tenants` lines close short jobs of all four tenants in consecutive cycles of each stream, from full windows and lists, and the flagged ones close a job on the a-priori stream in every cycle for 128 cycles of each round. No fault-free stimulus closes more than one job a cycle on a stream, so these tests pass with a refill of one job a cycle. The second job of a refill serves a beat that closes two jobs (a beat of the next job that is an overrun or carries an early TLAST). The double-close tests send such beats 32 cycles in a row for one tenant and for four tenants in turn, but were not run against a refill of one job a cycle, so whether they catch it is not known. The first-beat tests also pass when every job reaches the trackers up to three cycles late, because the job is then still known in time for the beat. The checker assertion `a_learn_bound` catches a delay of two cycles or more, and of one cycle in the array build. |
| Weak-layer tests that do not catch the old center scale | `top_reduced_weak_layer_center` passes on the RTL before the center exponent, because at channel codes of -2 to 2 the LLRs are 0 or 1 LSB. The `_signs` lines (64-QAM, codes -8 to 8) and `top_reduced_weak_center_directed` fail on that RTL. In the directed case byte 5 is 0, not negative, because the counter-hypotheses of bits 4 and 5 lie under half an LSB above lambda_ML, so the test requires the model's bytes and a byte 5 that is not positive. |
| Units that miss the half-period port budgets | Every unit and part now gets half a period at each port and a quarter period on each path between two ports, and many paths that met the earlier quarter-period budgets no longer do. `make sta` fails for `spt_sched` (-101.6 ps at WC, a flush bit through the round-robin pick to the issue outputs, port to port), `spt_ingress_chan` (-175.6 ps, a beat judged against the tracker's current job to the close record, port to port), `spt_ingress_ant_table` (-512.4 ps, the a-priori unit's match over every buffered element to `apri_accepted_o`), `spt_ingress_ant_stream` (-978.3 ps at WC and -140.6 ps at BC, the flush through the beat judgement and coverage to `elem_in_o`), `spt_qrd_seq` (-63.7 ps, a dot result into its square) and `spt_rot` (-31.9 ps, the input element's tag through the head classification and the grant into the arbiter's deficit), and before layout for hold at RAM pins driven straight from input ports (`spt_rstore`, `spt_ingress_chan`, `spt_ingress_ant_stream`, `spt_ingress_track`, -20.0 ps). `spt_qrd` passes with +165.7 ps at WC and `spt_egress` with +77.0 ps, under the 260 ps margin. Most of these inputs come from flops of the driving unit, and the tops, which time the same paths whole, meet them (Results), so a budget by port, with small delays on registered ports, would bound them, and is not written. The block's own ports take the same half period, which the specification does not state, and both tops fail at their ports: the reduced build's front-end stream enters without an input register. Each path between two ports of a unit takes a quarter period beyond the cycle and is bounded only where `make sta` sees both of its ends. The reset copies and their nets sit in `spt_core` and are timed by `make sta` of the tops without wires (removal +16.8 ps at WC). The reset port's minimum delay of 45 ps over-promises by about 10 ps at BC against the copy's own 34.4 ps. The delays are taken from the clock at the first flop the constraint file finds, so skew inside a unit is not counted. The figures are in `doc/implementation.rst`. |
| Coverage is line and branch only | Toggle and expression coverage are not collected. |
| Power-up cycle of the tenant-ready bits not compared | The model is not compared in the first simulated cycle, before the first clock edge, where the asynchronous reset has not yet acted on flops that start at random values in Verilator. |
| The record-close tests catch only a full leak | `top_reduced_record_close` and the record commit tests close front-end groups in the cycles around their records' record-done events and fail when the tenant's 8 R slots are then gone. A fault that leaks a slot on some of these closes but not all would pass. |
| Link runs in CI are short | `top_link` judges 32 blocks a build, so its margin of two blocks dominates, and the link isolation runs in `make test` judge 10,000-cycle windows. The 512-block and 100,000-cycle runs are under `make link`, outside CI. `top_link_soft` runs its soft pass at 2 layers, while `link_soft` runs the 4-layer condition, of which 48 blocks took 374 s. |
| CI over the half-hour aim | `.ci/run` on a clean clone of commit feb1ab7 with an empty HOME, with nothing else running, took 1,821 s from the start of lint with 14,120 CPU seconds, 21 s over the aim of 1,800 s, and ended with `328 passed, 0 failed` (lists 322 passed with the six listed known issues failing, the mutants as the table records them, coverage as in Results). The test lists took 1,813 s and 8,374 CPU seconds, with the mutants' 1,765 s and 5,339 CPU seconds beside them. A run of commit 2642bef in an earlier session took 3,593 s with 27,618 CPU seconds; the two runs were not repeated on one machine, so how much of the difference the tree accounts for is not known. |
