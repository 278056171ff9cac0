# Spinetail-MIMO

Spinetail-MIMO is a soft-output MIMO detector for massive-array base-station receivers. It takes
64 receive ports and up to 8 spatial layers with QPSK to 256-QAM per layer, searches each resource
element with a max-log list sphere decoder and a repeated-tree search for the counter-hypotheses
that the list misses, and returns 8-bit LLRs. Four tenants share the block, each with its own
descriptor queue, buffers, engine-context quota and interrupt. Everything runs on one 384 MHz clock.

```
 s_axis_ant  (512) -+                                              +-> m_axis_llr (128, TDEST = tenant)
 s_axis_chan (256) -+-> spt_ingress -> spt_qrd -> spt_rot -+        |
 s_axis_fe   (256) -+   (reduced build: straight to store) +-> spt_rstore -> load bus -> 16 x spt_engine -> spt_egress
 s_axil -> spt_csr <-> spt_desc                               spt_sched (DRR, reorder entries, engine choice)
```

Release 1.0 is not declared. Both builds are feature complete and pass their test lists, but
`make pnr` passes four units only, `spt_qrd`, `spt_rot`, `spt_rts` and two parts of `spt_tse` are
past the layout size with no parameter that reduces them, the array build has no netlist, and the
reduced build's netlist fails setup by 716.6 ps in `spt_rstore` (see Known issues).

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
- Per-tenant isolation: static buffer partitions, deficit round robin in engine cycles charged as
  nodes are spent, per-tenant context quotas, per-tenant output flow control and tenant reset.
- Bit-exact C++ transaction-level model and a floating-point NumPy reference with exhaustive max-log
  search.

## Documents

- `doc/interface.rst`: ports, streams, registers, jobs, errors, resets, every numeric rule of the
  detector, and the measurement conditions.
- `doc/microarchitecture.rst`: the units and the signals between them.
- `doc/verification.rst`: the test plan, its cover points and the coverage exclusions.
- `doc/design_review.rst`: faults found in the plan, their fixes and the tests that cover them.
- `sw/spt_regs.h`: the register header.

## Running

```
make lint                  # Verilator -Wall and slang on each build
make elab                  # Yosys read_slang, no latch, loop, undriven or multiply driven net
make test VARIANT=array    # unit and top-level tests, closing with "N passed, N failed"
make test VARIANT=reduced
make formal                # SymbiYosys proofs of the share bound and the reorder buffers
make mutants               # one-line RTL faults from dv/mutants/mutants.tsv, each on a copy
make coverage              # line and branch coverage of rtl/ and the test plan's cover points
make accuracy              # bit-exact model against exhaustive max-log, 20,000 elements a condition
make synth DESIGN=spt_tse  # OpenROAD flow synthesis of one unit on ASAP7, outside CI
make sta DESIGN=spt_tse    # setup at the slow corner and hold at the fast corner, outside CI
make synth DESIGN=spt_top_array  # spt_engine, spt_qrd and spt_rot once, then the top around them
make sta-model             # liberty models of those netlists, checked at their ports
make sta DESIGN=spt_top_array    # timing of the top netlist with their models
make netsim-synth          # the reduced build at NETSIM_ENGINES engines (default 1)
make netsim                # a reset from X and a replayed harness test on that netlist, outside CI
make synth-glue DESIGN=spt_tse  # a unit's own logic, with its layout parts as black boxes
make pnr DESIGN=spt_desc   # OpenROAD flow through routing of one unit, outside CI
make pnr DESIGN=spt_ingress      # the same for each layout part of a unit
make pnr                   # the same for every unit
.ci/run                    # what CI runs
```

CI runs `.ci/run`, which installs what it needs and closes with `N passed, N failed`. It runs
`make lint`, `make elab`, both test lists, `make formal` and `make mutants` side by side, with the
number of test, mutant and compile jobs sized from `nproc` and the memory. The test lists run once,
on harnesses built with coverage (`HARNESS_FLAGS="--coverage-line --coverage-user"`), and each
top-level test leaves its counts in `build/cov/data`, from which `make coverage-merge` gives the
same report as `make coverage`. The mutants start once the build lines of both lists have finished,
because every copy builds against the compiler cache of those builds and recompiles only the
generated files that its change touches. Within a list the builds start first and then the tests
with the most elements. Tests listed in `dv/tests/known_issues.list` are reported as KNOWN and do
not fail the run, and one that passes while listed fails it.

The last `.ci/run` took 2,573 s (42.9 min), in a fresh clone with an empty HOME and a cold compiler
cache, on this machine's 8 cores and 23 GB, with three layouts in detailed routing and a fourth in
global routing beside it (load average 12 to 14). It ended with `158 passed, 0 failed`. Its phases
ran side by side: `make lint` 116 s, `make elab` 524 s and `make formal` 191 s; the two harnesses,
built with coverage, took 878 s and 797 s; the array list took 2,568 s and the reduced list 2,371 s;
the mutants took 1,378 s; the coverage merge took 3 s. The run before it, on an earlier commit with
one netlist simulation beside it for its first 15 minutes, took 1,500 s (25.0 min), within the
half-hour aim, which the last run missed because of the layouts beside it.

The harness runs the requirements' scenario directly:

```
make harness VARIANT=array
./obj_dir/spt_harness --variant=array --tenants=4 --layers=4 --qam=64,64,64,64 --snr-db=20 --budget=128 --seed=11
```

## Results

Each figure names the command that measured it. Clock figures assume 384 MHz. Figures from the
test lists come from the last `.ci/run`, on harnesses built with coverage, unless the row says
otherwise. That run ended with `158 passed, 0 failed`, with `top_frontend_share` and
`unit_spt_egress_rotation` reported as known issues.

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Aggregate rate at the throughput condition (4 layers, 64-QAM, 20 dB, budget 128, L = 8, K = 15, four tenants backlogged) | at least 48 M elements/s | 59.4 M elements/s | `make test VARIANT=array` (`top_throughput`) |
| Engine utilization at that condition | at least 85 % | 87.9 % (mean 90.9 nodes an element) | the same |
| One tenant alone, budget-exhausting elements (budget 128 at 0 dB) | none stated | 48.0 M elements/s at 99.9 % utilization | the same (`top_lone_tenant`) |
| Worst share of a tenant beside a stalled hog (large hog budget), 100,000-cycle windows | at least 0.95 of its weighted share | 1.001 (7 windows) | the same (`top_isolation`) |
| Job latency beside the stalled hog against the hog idle | at most 1.10 | 1.008 to 1.015 | the same (`top_isolation`) |
| The requirements' hog run at the run's budget (`--budget=128 --hog=0`), hog stalled with its 256 reorder entries taken | share at least 0.95, latency at most 1.10 | reorder buffer full in 26 of 26 windows, worst share 1.333, latency 0.992 to 0.993; reduced build 27 of 27, 1.333, 1.002 to 1.003 | `make test` (`top_requirements_hog_isolation`, `top_reduced_requirements_hog_isolation`) |
| Reduced build at the throughput condition | at least 48 M elements/s, 85 % | 59.5 M elements/s, 88.2 % | `make test VARIANT=reduced` (`top_reduced_throughput`) |
| Reduced build beside a stalled hog | share at least 0.95, latency at most 1.10 | share 1.000, latency 1.020 to 1.025 | the same (`top_reduced_isolation`) |
| Job latency of a newly active tenant while another holds its full context quota with budget-512 elements | at most 1.10 | 1.014 | `make test VARIANT=array` (`top_no_lending`) |
| Engine contexts held (CTX_HELD, read every 256 cycles) by a tenant of quota 16 within the lending limit beside a tenant of quota 48 above it, two tenants disabled | no more than quota plus the disabled tenants' 64 contexts, and no lending above the limit | peak 80 and 48 | the same (`top_lending`) |
| Worst share with one tenant at budget 65,536, then 128 | at least 0.95 | 1.000 (202 windows) | the same (`top_charge_spent`) |
| Worst share of a tenant reset and given weight 3 of 6 and quota 64, 25,000-cycle windows from the completion of its first new job | at least 0.95 | 0.953 (23 windows); reduced build 0.958 (22 windows) | `make test VARIANT=array` (`top_tenant_reconfig`), `make test VARIANT=reduced` (`top_reduced_tenant_reconfig`) |
| LLRs within 1 LSB of exhaustive max-log, unlimited budget, L = K = 16 (20,000 elements each of 4-layer 16-QAM and 2-layer 256-QAM, at 10, 15 and 20 dB, and 0 and 5 dB with clip 127) | at least 99 % of bits | 100 % of bits in every run | `make accuracy` (bit-exact model) |
| Hard decision equal to exhaustive ML, 4-layer 16-QAM, 15 dB, budget 128 | at least 99.5 % | 100 % | `make accuracy` (bit-exact model) |
| Both accuracy targets on the first 4,000 elements of each of those conditions | the same | 100 % of bits and 100 % of hard decisions | `make test VARIANT=array` (`accuracy_model`, bit-exact model) |
| LLRs of the array build within 1 LSB of exhaustive max-log, unlimited budget, L = K = 16 (1,024 elements each of 4-layer 16-QAM at 0 dB and 2-layer 256-QAM at 5 dB, clip 127) | at least 99 % of bits | 100 % of bits in both runs, none exhausted | `make test VARIANT=array` (`top_accuracy_16qam`, `top_accuracy_256qam`) |
| LLRs of the reduced build within 1 LSB of exhaustive max-log, unlimited budget, L = K = 16 (1,024 elements each of 4-layer 16-QAM at 0 dB and 2-layer 256-QAM at 5 dB, clip 127) | at least 99 % of bits | 100 % of bits in both runs, none exhausted | `make test VARIANT=reduced` (`top_reduced_accuracy_16qam`, `top_reduced_accuracy_256qam`) |
| LLRs of the reduced build within 1 LSB of exhaustive max-log, 20,000 elements at each unlimited-budget condition of the target | at least 99 % of bits | 100 % of bits at all eight conditions, none exhausted | the line of `top_reduced_accuracy_16qam` with `--elems=1000 --jobs=5` and each condition's layers, QAM order, SNR and clip, run by hand |
| Hard decision equal to exhaustive ML at the default budget (4-layer 16-QAM, 15 dB, budget 128), read from the LLR signs | at least 99.5 % | 100 % of 2,048 elements in each build; 100 % of 20,000 elements in the reduced build | `make test` (`top_accuracy_default_budget`, `top_reduced_accuracy_default_budget`); the reduced line with `--elems=1000 --jobs=5`, run by hand |
| Reduced build, one tenant alone | none stated | 47.95 M elements/s at 99.9 % utilization with budget-exhausting elements, 59.6 M elements/s at 88.3 % at the throughput condition | `make test VARIANT=reduced` (`top_reduced_lone_tenant`) |
| Reduced build, worst share with one tenant at budget 65,536, then 128 | at least 0.95 | 1.000 (202 windows) | the same (`top_reduced_charge_spent`) |
| Reduced build, worst engine-cycle share of an 8-layer and a 4-layer tenant | at least 0.95 | 1.000 (60 windows) | the same (`top_reduced_mixed_layers`) |
| QR, 64 x 4 from group start to last write | at most 200 cycles | 187 cycles | `make unit UNIT=spt_qrd` |
| QR, 64 x 8 from group start to last write | at most 640 cycles | 472 cycles | `make unit UNIT=spt_qrd` |
| Rotation interval, n = 1 to 8 layers | one element every 4 cycles at 4 layers, every 8 at 8 | max(4, n) cycles at every n | `make unit UNIT=spt_rot` |
| QR share by compute cycles, 4-layer and 8-layer tenant, weights 1:1 and 1:3 | within 5 % of the weighted share | 0.503 and 0.251 for the 4-layer tenant | `unit_spt_qrd_share` in `make test VARIANT=array` |
| Engine expansions a cycle with all eight contexts held | none stated | 0.83 | `make unit UNIT=spt_engine` |
| `spt_engine` timing, synthesized netlist without wires, setup at the slow corner (ASAP7 RVT SS) and hold at the fast corner (RVT FF) | no negative slack at 384 MHz | setup met, worst slack +174.6 ps; hold met, worst slack +14.1 ps | `make synth DESIGN=spt_engine` then `make sta DESIGN=spt_engine` |
| `spt_top_reduced` timing, the same, with liberty models of its 16 engines | no negative slack at 384 MHz | setup fails by 716.6 ps (total -322,772.4 ps) in `spt_rstore` (see known issues); hold met, worst slack +19.2 ps | `make sta DESIGN=spt_top_reduced` |
| `spt_top_array` timing, the same | no negative slack at 384 MHz | not measured, no netlist (see known issues) | `make sta DESIGN=spt_top_array` |
| Synthesized `spt_top_reduced` at one engine, started from X in Icarus | every control output known after reset | known in all 256 cycles after reset, low in reset, ID read correct | `make netsim-reset` |
| Synthesized `spt_top_reduced` at one engine, `NETSIM_TEST` replayed cycle by cycle from the RTL run, flops and macro words started at 0 | passes one top-level test against the model | every output as in the RTL in all 2,645 cycles, 64 of 64 LLR beats as in the model (netlist of the current RTL) | `make netsim-replay` |
| Line and branch-arm coverage of `rtl/` over both builds' top-level tests | at least 90 %, every test-plan cover point hit | lines 99.8 %, branch arms 98.6 %, 42 of 42 cover points | `make coverage-merge` after the lists in `.ci/run` |
| Full-size elaboration, flattened with 16 engines | no latch, loop, undriven or multiply driven net | passes; `spt_top_array` 136 s of CPU time and 4.3 GB peak, `spt_top_reduced` 106 s and 4.0 GB | `make elab` |
| Mutants (30 one-line faults) | every one killed, proved equivalent or waived (at most two) | 29 killed, 1 proved equivalent by eqy, none waived | `make mutants` in `.ci/run` |

### Synthesis

The full-size design is synthesized hierarchically. `spt_engine` is synthesized once as its own
netlist, and each top is synthesized around it as a black box (`SYNTH_BLACKBOXES=spt_engine`). The
array top also keeps `spt_qrd` and `spt_rot` as black boxes, each synthesized once on its own. A
top's run stops at its netlist. `ENGINE_WORK`, `QRD_WORK` and `ROT_WORK` name the folders of those
netlists when they differ from `SYN_WORK`, for example
`make synth DESIGN=spt_top_array SYN_WORK=build/syn_array ENGINE_WORK=build/syn_engine`.

Cells and area are from the synthesis statistics of each run and include the register-file macros at
their liberty area. A top's figures leave out its sixteen engines. Run times were taken on a shared
8-core machine, under a load average between 12 and 28 for the engine and the array top and near 5
for the two `spt_top_reduced` runs and near 15 for `spt_qrd` and `spt_rot`, so most are far above those of an idle
machine. The engine netlist and the full-size `spt_top_reduced` netlist are from the current RTL.
The one-engine `spt_top_reduced` netlist is from the RTL before the register count of accepted
elements was widened and before the last change to the front end's tenant-ready bit.

| Run | Cells | Area (um^2) | Macros | Run time | Peak memory | Command |
| --- | --- | --- | --- | --- | --- | --- |
| `spt_engine` (one of 16) | 234,676 | 36,495 | 79 | 31 min | 1.11 GB | `make synth DESIGN=spt_engine` |
| `spt_top_reduced` without its engines | 158,666 | 57,291 | 304 | 8.2 min | 1.00 GB | `make synth DESIGN=spt_top_reduced` |
| `spt_top_array` without its engines | not finished, stopped in ABC | | | over 171 min | over 4.7 GB | `make synth DESIGN=spt_top_array` |
| `spt_top_reduced` at one engine, without it | 149,467 | 56,355 | 304 | 6.8 min | 0.95 GB | `make netsim-synth` |
| `spt_egress` | 27,589 | 23,373 | 96 | 28 min | 0.21 GB | `make synth DESIGN=spt_egress` |
| `spt_desc` | 14,583 | 6,298 | 56 | 2.3 min | 0.19 GB | `make synth DESIGN=spt_desc` |
| `spt_csr` | 13,797 | 1,913 | 0 | 3.5 min | 0.19 GB | `make synth DESIGN=spt_csr` |
| `spt_sched` | 13,455 | 1,665 | 0 | 2.8 min | 0.24 GB | `make synth DESIGN=spt_sched` |
| `spt_rot` | 527,197 | 72,321 | 32 | 66 min | 2.17 GB | `make synth DESIGN=spt_rot` |
| `spt_qrd` | 530,739 | 71,641 | 24 | 49 min | 2.16 GB | `make synth DESIGN=spt_qrd` |

Sixteen engines come to about 3.77 million cells and 585,000 um^2, so the reduced build is about
3.92 million cells and 642,000 um^2 in all.

### Timing

`make sta DESIGN=<design>` times a netlist without wires at 384 MHz with `syn/sta_stitched.tcl`:
setup with the RVT SS libraries (WC), hold with the RVT FF libraries (BC), and the separate minimum
and maximum port delays of `syn/constraint.sdc`. It reports the worst slack of the endpoints in each
unit. The netlist has no buffering yet, so two rules apply before placement. Recovery and removal
checks are off, and the tree of the synchronized reset (`u_rst_sync`) is ideal, with no delay or
slew through its buffers and inverters, as the clock is. That reset drives about 5,800 pins from one
inverter in the top, which alone puts 770 ns on the paths that it gates, such as `s_axil_wready`.
The layout flow buffers both and times them after placement.

A top is linked against a liberty model of the engine at each corner (`STA_ENGINE=model`, the
default), because sixteen flat engine netlists would need about 16 GB in OpenSTA (one needs 1.1 GB).
The array top is also linked against models of `spt_qrd` and `spt_rot`. `make sta-model`
writes the models from each unit's netlist with OpenSTA's `write_timing_model`
(`syn/sta_model.tcl`) and checks each one against the flat engine netlist at every port
(`syn/sta_model_check.tcl`). The target fails unless the model gives the flat netlist's setup slack
at WC and hold slack at BC within 1 ps at every port. The extracted model carries only the longest
clock-to-output delay of each output, so the BC model has its output delay tables lowered to the
shortest path and is used for hold checks only. The models do not cover the following:

- paths inside the engine, which `make sta DESIGN=spt_engine` times on the flat netlist
- the slew at the engine inputs, because the model's setup and hold constraints are taken at an
  ideal input slew
- setup at the fast corner, which is not reported

`STA_ENGINE=netlist` links the sixteen flat engine netlists instead. That analysis was not run.

The tables give the worst endpoint slack of each unit. The combinational cells of a flattened
netlist lose their unit's name, so the cells and area counted for a unit are its registers and
macros only. Whole units are sized by the per-unit runs above and in the layout table.

| Unit in `spt_engine` | Registers and macros | Their area (um^2) | Setup WC | Hold BC |
| --- | --- | --- | --- | --- |
| `spt_tse` | 15,775 | 8,248 | +178.3 ps | +14.1 ps |
| `spt_rts` | 4,322 | 5,867 | +174.6 ps | +18.7 ps |
| `spt_llr` | 3,039 | 1,108 | +313.0 ps | +46.1 ps |
| whole engine | 234,676 (all cells) | 36,495 | +174.6 ps | +14.1 ps |

The engine figures are from `make sta DESIGN=spt_engine` on the engine netlist of the current RTL,
which took 1 min and 1.13 GB. The model check and the `spt_top_reduced` figures below are from the
engine netlist before the two engine changes made for netlist simulation. The model check passed at all 672 ports with a largest difference of 0.00 ps at both corners
(`make sta-model`, 2.4 min and 0.84 GB).

| Unit in `spt_top_reduced` | Registers and macros | Their area (um^2) | Setup WC | Hold BC |
| --- | --- | --- | --- | --- |
| `spt_csr` | 2,192 | 826 | +1298.2 ps | +36.0 ps |
| `spt_desc` | 1,302 | 5,080 | +792.3 ps | +19.2 ps |
| `spt_ingress` | 7,916 | 4,049 | +290.5 ps | +28.3 ps |
| `spt_rstore` | 3,259 | 12,512 | -716.6 ps | +19.3 ps |
| `spt_sched` | 1,035 | 391 | +998.6 ps | +30.9 ps |
| `spt_egress` | 2,984 | 21,319 | +1098.0 ps | +28.2 ps |
| 16 engine models, at their ports | 16 | 584,252 | +1200.5 ps | +80.0 ps |
| whole top | | | -716.6 ps | +19.2 ps |

These figures are from `make sta DESIGN=spt_top_reduced` on the netlist of the current RTL, with the
engine models of the current engine netlist, which `make sta-model` checked at all 672 ports with a
largest difference of 0.00 ps at both corners. The run took under a minute and under 1 GB. Setup
fails at the side data of the vector queue in `spt_rstore` (`side_q`), whose write decode of the
tenant and its write pointer ends in one INVx1 that drives 75 loads (361.6 fF, 2,325.9 ps) with no
buffer. The netlist of the RTL before the last register-count and front-end changes met setup there
with +101.7 ps, so the synthesis buffered that decode differently. The egress failed setup by
1849.1 ps (total -625,511.7 ps over 385 endpoints) before its data RAM read address was registered
once per tenant group of 16 macros: the read selection drove the address pins of all 64
`fakeregfile_128x64` macros through about 20 cells and two unbuffered nets of 33 and 64 pins. The
array build has no netlist yet, so `spt_qrd` and `spt_rot` have not been timed.

### Netlist simulation

`make netsim-synth` synthesizes `spt_top_reduced` at `NETSIM_ENGINES` engines around the engine
netlist. The full-size reduced build (about 3.9 million cells) is too large to simulate on this
machine, so the netlist is checked at one engine, about 382,000 cells with the engine. The netlists
in the table below were synthesized from the RTL of commit 277503c, before the egress read pipeline
was changed, except for the row that names the current RTL, which was run on a one-engine netlist
of the current RTL. Every row used the engine netlist from before the two engine changes for
netlist simulation described below, unless it says otherwise. `make netsim` must be run again after
`make netsim-synth` whenever the RTL of the reduced build changes. `SYN_WORK` and `ENGINE_WORK` name
the synthesis folders when they are not `build/syn`. Both checks simulate the netlists in Icarus
with the platform's RVT cell models (`*RVT*.v` and `empty.v`) and the behavioural `fakeregfile`
models in `dv/netlist`, whose ports `make netsim-macros` first compares with the platform's LEF and
liberty views. `make netsim` runs the reset check and then the replay, and fails if either does not
print PASS.

The replay runs one top-level test (`NETSIM_TEST`, one tenant, 4 layers, 16-QAM, two jobs of 32
elements, L = 4 and K = 4) on the RTL harness built with `EngineCount` set to `NETSIM_ENGINES`. That
run must pass against the model as every harness run does. With `--record=PREFIX` the harness also
writes every port of `spt_top_reduced` in each cycle to `PREFIX.cycles`, sampled after the inputs
have settled and before the rising edge, and every LLR beat that the model predicts to
`PREFIX.beats`. `dv/netlist/tb_netlist_replay.sv` drives the recorded inputs into the netlist one
cycle at a time and checks the following:

- every valid, ready, `irq` and tenant-ready output in every cycle against the RTL
- response and stream payload against the RTL while its valid is high
- every LLR beat handed over by the netlist (TVALID and TREADY high) against the model's next beat
  for its tenant, in TUSER, TKEEP, TLAST and the kept bytes of TDATA

An unknown bit from the netlist counts as a mismatch. The first cycle of a reset is not compared,
as in the harness, because the RTL starts from random values. The bench fails on any mismatch, a
file that cannot be opened, an unparsed line, a model beat that the netlist never sends, or a run
without cycles or beats, and it stops after 20 mismatches.

In the replay every flop and every macro word starts at 0 rather than X. `dv/netlist/zero_init.py`
writes copies of the cell models whose sequential primitives start at 0, and the macro models clear
their words when `SPT_NETSIM_ZERO_INIT` is defined. The reset check still starts from X.

Started from X, the replay on the engine netlist before those changes diverged from the RTL at cycle
236, when the first element was searched. This was X pessimism of the gate models, not a dependence
of the RTL on an unwritten value. The row copy of `spt_tse_load` left the Rs entries at and past an
element's layer count unwritten, and the search multiplies them by symbols that `spt_tse` sets to 0
for those columns. The synthesized multipliers combine such a bit with its own inverse, for example
in the AO21 cell `_297233_` (A1 at 1, A2 the inverted bit 431 of the odd row word, B the NOR2
`_297232_` of A2 and a 0), whose output is 1 for either value but X in the cell model. The X reached
the stage-2 sums, the child (`u_tse.u_pd.out_child_o`), `u_tse.remaining_q` and then
`m_axis_llr_tvalid`. With those row bits set to 4,096 random values, every input of the stage-2 sum
registers of that expansion kept one value, and no other input of it was X. The loader now writes
those entries as zero, and `spt_tse_checker` asserts it (the assertion fails in
`make unit UNIT=spt_engine` without the change). The engine synthesized with that change showed a
second case. Four bits of `u_tse.phase_q` turned X at the first edge after reset, because cells that
merge the context and depth of the empty stage-5 operation (`op_s5` of `spt_tse_pd`, without reset)
into the phase logic cannot resolve them, although its valid is low. That register now has a reset.
Both changes were made for netlist simulation and change no result. The engine netlist of the
current RTL meets setup at WC with +174.6 ps and hold at BC with +14.1 ps
(`make sta DESIGN=spt_engine`), the figures in the Synthesis and Timing tables above.

The reset check (`dv/netlist/tb_netlist_reset.sv`) starts every flop at X, holds `rst_n` low for 16
cycles, and fails on any X or Z on a ready, valid, `irq` or tenant-ready output, or on one that is
not low in reset. Response and stream fields are payload and are checked only while their valid is
high. After 256 checked cycles the bench reads the ID register and compares it with the
specification's value. The bench sees only the outputs, so a flop without reset that loads a known
value at the first clock edge in reset is not caught. A copy with the reset of the register-port
state flop `state_q[1]` of `spt_csr` tied off still passes, while the copy in the table below fails.

The faulted copies in the table are scratch files in the build folder and never enter the project.

| Check | Result | Run time | Peak memory | Command |
| --- | --- | --- | --- | --- |
| Macro models against the LEF and liberty views | 3 of 3 match | | | `make netsim-macros` |
| Reset from X in Icarus, one engine | passes, 275 cycles checked | 2.9 min | 4.3 GB | `make netsim-reset` |
| The same on a copy of the netlist in which the `tenant_en_q[0]` flop of `spt_csr` has its reset tied off | fails, X on `fe_tenant_ready[0]` in all 256 cycles after reset | 3.1 min | 4.3 GB | `make netsim-reset NETSIM=<folder> NETSIM_TOP=<copy>` |
| `NETSIM_TEST` on the RTL at one engine, recorded | passes against the model, 64 elements in 2,641 cycles, none exhausted | | | `make netsim-record` |
| Replay of that run on the netlist, one engine | passes, 2,641 cycles with every output as in the RTL, 64 beats as in the model | 13.2 min (simulation alone) | 1.5 GB (4.3 GB while Icarus compiles) | `make netsim-replay` |
| The same on a copy of the engine netlist in which the AND2 that feeds the new value of bit 5 of `u_llr.eng_egr_res_o` is an OR2 (cell `_335804_`) | fails from the first beat at cycle 529, with bit 5 of LLR byte 0 set in every beat (0x40 read as 0x60) against both the RTL and the model, stopped after 20 mismatches | 4.8 min | 4.3 GB | `make netsim-replay NETSIM=<folder> NETSIM_ENGINE=<copy>` |
| Both checks with the macro check and the RTL run, one engine | passes, reset and replay both print PASS | 17.2 min | 4.3 GB | `make netsim` |
| The same on the one-engine netlist of the current RTL (149,467 cells without the engine) | passes; reset 275 cycles, replay 2,645 cycles with every output as in the RTL and 64 beats as in the model | 25 min beside a CI run | | `make netsim` |
| Replay with flops and macro words starting at X | fails, `m_axis_llr_tvalid` X from cycle 236 where the RTL has 0 | 1.5 min to the 20th mismatch | 4.3 GB | the replay bench with the platform's cell models as they are |
| The same with only the 1,056 staging flops of the Rs entries of columns 4 to 7 in `spt_tse_load` loaded 0 in the first three cycles | passes, 2,645 cycles with every output as in the RTL, 64 beats as in the model | 17.8 min | 4.3 GB | the same, with those flops' D pins forced to 0 |
| Replay from X on the engine netlist of the current RTL (234,676 cells, 36,495 um^2, 31 min and 1.11 GB to synthesize) | passes, 2,645 cycles with every output as in the RTL, 64 beats as in the model | 14.5 min | 4.3 GB | `make synth DESIGN=spt_engine`, then the replay bench with the platform's cell models as they are |
| Harness test on the netlist in Verilator | not finished, Verilator stopped after 33 min in its passes | over 33 min | over 4.0 GB | `make netsim-harness` (not part of `make netsim`) |

### Formal and elaboration

`make formal` proves at two tenants and without a bound that the scheduler keeps the share bound of
the interface specification, with its deficit accounting and one-quantum cap (k-induction, smtbmc
with yices). The reorder flags and heads are proved in order and complete without a bound (abc pdr),
and the whole egress with its RAMs and output pipeline to a depth of 18 cycles (abc bmc3), because
abc pdr does not close on it. An undecided proof fails the target. `make elab` checks each build
flattened at full size, with all 16 engines. The bit-exact model itself passes its self-tests
(`make model`), and the floating-point model's sorted QR agrees with scipy.linalg
(`python3 dv/float/test_float.py`).

### Layout

`make pnr` takes each unit alone through the OpenROAD flow on ASAP7, from `syn/config.mk` and
`syn/constraint.sdc`, at 384 MHz (2,604 ps) with separate minimum and maximum delays on every data
port, and `make pnr DESIGN=<unit>` runs one unit in `build/pnr/<unit>`. Each run ends with
`scripts/pnr_report.py`, which passes the unit only with every net routed, no router DRC violation,
and no negative setup or hold slack at the slow corner (WC) or the fast corner (BC), timed on the
parasitics extracted from the routes. The table gives setup at WC and hold at BC, and the script
prints all four.

Units under about 40,000 cells after synthesis are laid out whole. A larger unit is laid out by its
parts where each part is under that size. Its parts are listed in the Makefile (`PNR_PARTS_<unit>`),
and `make pnr DESIGN=<unit>` then lays out every part as a design of its own in `build/pnr/<part>`,
checks each with `scripts/pnr_report.py` and fails the unit if any part fails. The unit's own logic
outside its parts is not laid out. `make synth-glue DESIGN=<unit>` synthesizes the unit with its
parts as black boxes and gives the size of that logic. A unit or part past the size that neither a
parameter nor a list of parts brings under it is listed in `PNR_OVERSIZE`, and `make pnr` fails it
at once, without running the flow.

| Unit | Laid out | Own logic not laid out |
| --- | --- | --- |
| `spt_csr`, `spt_desc`, `spt_sched`, `spt_llr`, `spt_egress`, `spt_rstore` | whole | none |
| `spt_ingress` | by parts: `spt_ingress_ant`, `spt_ingress_chan`, `spt_ingress_jobs` and `spt_ingress_track` | 800 cells |
| `spt_tse` | by parts, and fails: `spt_tse_load` is laid out, while `spt_tse_pd` (with `spt_tse_order`) and `spt_tse_list` are past the size | 36,721 cells, of them 26 `fakeregfile_32x46` macros |
| `spt_qrd`, `spt_rot` | not laid out, fail, past the size with parts past it too | |
| `spt_rts` | not laid out, fails, past the size and without parts | |

Cells after synthesis include the macros and are from the command in the last column, the other
figures from `make pnr DESIGN=<unit or part>`. A part synthesized alone keeps every port, so it is
larger than inside its unit. The parts and own logic of `spt_ingress`, with `spt_ingress_track`
counted twice, come to 82,367 cells against 66,167 for the whole unit. The array build has one
`spt_ingress_track` for each input stream, with the same ports and no parameters, so one layout
covers both. `spt_ingress_fe` and `spt_ingress_rec` belong to the reduced build's ingress only, and
`make pnr` lays out every unit from the array build's file list.

| Unit or part | Size laid out | Cells after synthesis | Cells after layout | Area (um^2) | Setup WNS, WC | Hold WNS, BC | DRC | Unrouted | Synthesis |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `spt_csr` | whole, before its count of accepted elements was widened | 13,797 | 15,350 | 2,035 | +900.6 ps | +37.0 ps | 0 | 0 | `make synth DESIGN=spt_csr` |
| `spt_desc` | whole | 14,583, of them 56 `fakeregfile_32x46` macros | 24,093 and 56 macros | 8,142 | +580.1 ps | +23.5 ps | 0 | 0 | `make synth DESIGN=spt_desc` |
| `spt_sched` | whole | 13,455 | 13,938 | 1,681 | +390.7 ps | +41.2 ps | 0 | 0 | `make synth DESIGN=spt_sched` |
| `spt_egress` | whole | 30,841, of them 96 `fakeregfile` macros | not finished, stopped after 2 h 10 min in global routing, at the 19th of 30 overflow-removal passes | | | | | | `make synth DESIGN=spt_egress` |
| `spt_llr` | whole, `CORE_UTILIZATION=18` | 23,384 | 30,554 | 3,653 | +384.2 ps | +43.5 ps | 0 | 0 | `make synth DESIGN=spt_llr` |
| `spt_rstore` | whole | 29,476, of them 138 `fakeregfile_32x46` macros | not finished, paused in clock-tree synthesis for memory and then stopped | | | | | | `make synth DESIGN=spt_rstore` |
| `spt_qrd` | none, past the size limit | 530,739, of them 24 `fakeregfile_64x64` macros | fails | | | | | | `make synth DESIGN=spt_qrd` |
| `spt_rot` | none, past the size limit | 527,197, of them 32 `fakeregfile_64x64` macros | fails | | | | | | `make synth DESIGN=spt_rot` |
| `spt_ingress` | by parts | 66,167, of them 64 `fakeregfile` macros | | | | | | | `make synth DESIGN=spt_ingress` |
| `spt_ingress_ant` | whole | 26,818, of them 32 `fakeregfile_128x64` macros, before its count of accepted elements | not run | | | | | | `make synth DESIGN=spt_ingress_ant` |
| `spt_ingress_track` | whole, one of two | 18,638 | not finished, stopped in detailed routing (second pass, 6,888 violations) after 50 min of the run | | | | | | `make synth DESIGN=spt_ingress_track` |
| `spt_ingress_jobs` | whole | 11,448, of them 16 `fakeregfile_32x46` macros | 13,421 and 16 macros | 3,341 | +624.2 ps | +37.4 ps | 0 | 0 | `make synth DESIGN=spt_ingress_jobs` |
| `spt_ingress_chan` | whole | 6,025, of them 16 `fakeregfile_128x64` macros, before its count of accepted elements | not run | | | | | | `make synth DESIGN=spt_ingress_chan` |
| `spt_ingress`, own logic | not laid out | 800 | | | | | | | `make synth-glue DESIGN=spt_ingress` |
| `spt_tse` | by parts, fails | 154,718 | | | | | | | `make synth DESIGN=spt_tse` |
| `spt_tse_pd`, with `spt_tse_order` | none, past the size limit | 61,346 | fails | | | | | | `make synth DESIGN=spt_tse_pd` |
| `spt_tse_list` | none, past the size limit | 43,339, of them one `fakeregfile_128x64` macro | fails | | | | | | `make synth DESIGN=spt_tse_list` |
| `spt_tse_load` | whole | 16,755 | 16,754 | 2,358 | +914.3 ps | +32.7 ps | 0 | 0 | `make synth DESIGN=spt_tse_load` |
| `spt_tse`, own logic | not laid out | 36,721, of them 26 `fakeregfile_32x46` macros | | | | | | | `make synth-glue DESIGN=spt_tse` |
| `spt_rts` | none, past the size limit | 70,231, of them 52 `fakeregfile_32x46` macros | fails | | | | | | `make synth DESIGN=spt_rts` |

Each run used two threads on the shared machine. `spt_csr` took 67 minutes with a peak of 5.2 GB,
`spt_sched` 36 minutes with 4.3 GB, `spt_desc` 3 h 49 min with 9.5 GB and `spt_llr` about 2 h 40 min
with 12.1 GB (its detailed routing alone 1 h 55 min), most of each in detailed routing. The `spt_llr`
run was resumed at detailed routing from the results of an earlier run of the same RTL and flow
settings, which had been stopped there for memory. `spt_ingress_jobs` took 1 h 26 min with 5.3 GB
(detailed routing 64 min), beside two to four other layouts and a CI run. `spt_tse_load` was
killed in detailed routing when memory ran short during that CI run, and resumed there from its own
global routing, which took another 61 min with 6.2 GB. The hold margin of 20 ps in `syn/config.mk` repaired the two hold endpoints of `spt_desc` at
the fast corner, which an earlier run left at -0.98 ps, to +23.5 ps after routing.

Every part of `spt_ingress` and `spt_tse` synthesized in under 6 minutes with a peak under 0.35 GB,
and each one's netlist was read into the flow's database by the same `make synth`. The parts keep
the default utilization of 40 %. The part with the most pins for its area, `spt_ingress_track`
(2,819 pins on 2,502 um^2), then has about 10 % fewer pins per um of core perimeter than `spt_llr`
has at 18 %, where its 5,122 pins were placed.

`spt_rts` has no sub-modules. Its cells were located with a generic Yosys synthesis of the unit
(`read_slang` of the array file list with `SPT_ASAP7_MACROS`, then `synth -flatten -noabc`), which
gives 80,517 gates, flops and macros, each counted by the source line that it came from. The
estimate in the table scales each share to the 70,231 cells of `make synth DESIGN=spt_rts`.

| Logic of `spt_rts` | Share of the generic cells | Estimated cells |
| --- | --- | --- |
| candidate classes, a 37-bit subtraction and a threshold comparison for each of the 64 bit positions | 35.3 % | 24,800 |
| leaf update of the lambda row, a comparison and a selection for each position and the RAM write data | 22.7 % | 15,900 |
| list scan, the same for the working row | 16.9 % | 11,900 |
| label functions, context selection, RAM ports and cells without a source line | 9.9 % | 7,000 |
| sequencer and per-context class and label state | 6.4 % | 4,500 |
| constrained search setup | 5.8 % | 4,100 |
| working row (`acc_q`) | 2.9 % | 2,100 |

Two sub-modules would bring `spt_rts` under the size: one for the candidate classes (about 24,800
cells) and one for the list scan with its working row (about 14,000), which leaves about 31,500
cells in `spt_rts`. Both in one sub-module would come to about 38,800 cells, too close to the limit
to rely on. The class test can also be written as one comparison per position, the metric against
`lambda_ml` plus `thr_radius` formed once per context, in place of a subtraction and a comparison.
The two tests are equal because the 37-bit sum cannot overflow, and the change should remove about
half of the class logic. No parameter of the unit reduces it, because the 64 positions and the
eight contexts are package constants.

The two parts of `spt_tse` past the size were located in the same way. In `spt_tse_pd` most cells
come from multiplier and adder mapping, which keeps no source line, so each such cell was given the
pipeline stage of the nearest cell that has one. Stages 1 and 2 (the products of the R row and the
fixed symbols, their partial sums and the residual) then hold about 45 % of its 67,436 generic cells
and stages 3 to 5 with `spt_tse_order` about 55 %. Cutting the pipeline into two sub-modules between
stages 2 and 3 would give parts of roughly 28,000 and 34,000 cells and costs no cycle. In
`spt_tse_list` (22,324 generic cells) the metric flops take 23 %, the context selection ahead of the
worst search 24 %, the worst search itself 20 %, the 128-to-1 selection of the metric read port 21 %
and the counts and best metrics 12 %. Moving the three-stage worst search into a sub-module, or
keeping each leaf's metric beside its path in `u_path_ram` so that the read port needs no
selection, would each take about a fifth of the list out, leaving about 35,000 cells. These figures
are estimates scaled from shares of generic cells, whose ratio to the flow's cells differs between
kinds of logic (0.87 flow cells per generic cell in `spt_rts`, 0.91 in `spt_tse_pd` and 1.94 in
the mux-heavy `spt_tse_list`), so any new part must be measured with `make synth` before it is laid
out.

`spt_rot` comes to 527,197 cells, 72,321 um^2 with 32 `fakeregfile_64x64` macros, about thirteen
times the size. Nearly all of it is `spt_rot_mac`, about 502,000 cells once the unit's own logic and
`spt_rot_arb` below are taken away. Its 64 lanes form the 256 products of 16 bits a cycle that the
rotation rate needs at 64 ports. `spt_qrd` is as large, 530,739 cells and 71,641 um^2 with 24
`fakeregfile_64x64` macros, and its parts do not bring it under the size either, as the table shows.

| Part | Cells after synthesis | Synthesis |
| --- | --- | --- |
| `spt_rot`, own logic outside `spt_rot_mac` and `spt_rot_arb` | 24,455, of them 32 `fakeregfile_64x64` macros | `make synth-glue DESIGN=spt_rot PNR_PARTS_spt_rot="spt_rot_arb spt_rot_mac"` |
| `spt_rot_arb` | 793 | `make synth DESIGN=spt_rot_arb` |
| `spt_qrd_pivot` | stopped in ABC, with 223,272 gates handed to it against 628,158 for the whole unit | `make synth DESIGN=spt_qrd_pivot` |
| `spt_qrd_lanes` | not run | |
| `spt_qrd_out` | 44,451 | `make synth DESIGN=spt_qrd_out` |
| `spt_qrd_load` | 36,696 | `make synth DESIGN=spt_qrd_load` |
| `spt_lvlconst` | 31,782 | `make synth DESIGN=spt_lvlconst` |
| `spt_qrd_seq` | 15,722 | `make synth DESIGN=spt_qrd_seq` |
| `spt_qrd_sqrt` | 9,832 | `make synth DESIGN=spt_qrd_sqrt` |
| `spt_qrd_arb` | 3,275 | `make synth DESIGN=spt_qrd_arb` |
| `spt_qrd`, own logic outside those eight parts | 6,710, of them 24 `fakeregfile_64x64` macros | `make synth-glue DESIGN=spt_qrd` with `PNR_PARTS_spt_qrd` naming the eight parts |

Neither unit has a parameter that reduces it, because the lane and port counts are package
constants. A module parameter for the lane count of `spt_rot_mac`, `spt_qrd_lanes` and
`spt_qrd_pivot`, with the package value as its default, would let each be laid out at a reduced
size. The rest of each unit could then be laid out by parts as `spt_ingress` is, except
`spt_qrd_out`, which is a little past the size. In a generic synthesis of it, about 15,000 of its
21,811 cells are the multiplexers that pick the five R entries of each output beat from the 8 x 8
array `rs_q` through the permutation, so a sub-module for that selection would be its split.

## Known issues

Tests that fail stay in the suite and are listed in `dv/tests/known_issues.list`, which the test
runner reads. Targets missed and checks not run are listed here.

| Item | Status |
| --- | --- |
| `top_frontend_share` | Fails (0.83 of half the front-end cycles for the 8-layer tenant, needs 0.95). At its load the load bus, not the front end, limits the rate, so the run cannot show the front-end share. `unit_spt_qrd_share` and `unit_spt_rot` show it at each unit. |
| `unit_spt_egress_rotation` | Fails. With two to four tenants backlogged with complete elements and every ready bit high, the output does not always pick in strict round-robin order: a tenant is sometimes passed over for a few picks although its next element has long been complete (6 of 8 seeds, 10 breaks in 40 runs), because a head counts for the pick only once its first two beats have been read ahead into the output stage, and the read-ahead has its own round robin behind the element reads. In 41 random runs of `unit_spt_egress` no pick passed over a tenant whose complete head and ready bit had waited 12 cycles. The RTL is not changed. |
| Cut of an open front-end group | Not tested. From the commit of a group record to the last vector of the group, the front-end ready bit offers one more vector, while a beat of the next job that cuts the group needs a free R slot and two vector credits. With every R slot of the tenant in use, or with one credit left before the last vector of a group, that beat is an overrun although the bit is high, where the specification expects a cut (code 11). Found by reading the RTL. No test reaches these states. |
| Layout | Missed after two attempts. `make pnr` passes `spt_csr`, `spt_sched`, `spt_desc` and `spt_llr`, each whole, and the parts `spt_ingress_jobs` and `spt_tse_load` (`spt_csr` on the RTL before its count of accepted elements was widened to 6 bits a tenant). The second attempt at the other units and parts did not finish: `spt_egress` was stopped after 2 h 10 min in global routing with overflow left, after a placement that reported 4.5 % of its routing tiles overflowed at 40 % utilization, `spt_rstore` was stopped in clock-tree synthesis after it had been paused for memory, and `spt_ingress_track` was stopped in detailed routing to free the machine for CI. `spt_ingress_ant` and `spt_ingress_chan` were not run after their RTL changed. This machine's 23 GB allows about two layouts at a time, and the detailed routing of a unit of 20,000 to 30,000 cells took 2 to 4 hours. The full design has not been laid out. |
| Units past the layout size | `spt_qrd` (530,739 cells after synthesis), `spt_rot` (527,197) and `spt_rts` (70,231) have no parameter of their own that reduces lanes, ports, bit positions or contexts, because those sizes are package constants, and no set of parts under the size, so `make pnr` fails them. `spt_tse` (154,718) fails too, because two of its parts, `spt_tse_pd` (61,346) and `spt_tse_list` (43,339), are past the size. `spt_ingress` (66,167) is laid out by its parts, and its own logic (800 cells) and that of `spt_tse` (36,721) are not laid out. The Layout section gives the splits and parameters that would bring each under the size. |
| Full-size synthesis | Missed for the array build, after four runs. The `spt_engine` and `spt_top_reduced` netlists are written, each top around the engine black box (see Synthesis). The last `spt_top_array` run, on the RTL before the last changes to the QR load, the rotation and the ingress, was still in technology mapping (ABC) after 2 h 51 min, 2 h 05 min of it in ABC, at 4.7 GB, and was stopped to free the machine for the CI run; the three runs before it were stopped or killed for memory in their coarse optimization passes. The array build therefore has no netlist and no timing. `spt_qrd` and `spt_rot` alone took 49 and 66 min, most of it in ABC, for 530,739 and 527,197 cells. The engine netlist is of the current RTL, and the `spt_top_reduced` netlists predate the last register-count and front-end changes (see Synthesis). `make synth` of a top stops at the netlist, and the flow's database step after it has not been tried. |
| Full-size timing | The reduced build fails setup by 716.6 ps on its netlist without wires (`make sta DESIGN=spt_top_reduced`), in the write decode of the vector queue's side data in `spt_rstore`, where one inverter drives 75 loads without a buffer. The netlist before the last register-count and front-end changes met setup with +101.7 ps. No fix was made in the RTL (a registered per-tenant write enable of `side_q` would shorten the decode), and the layout of `spt_rstore`, whose repair would buffer that net, did not finish. The array build has no netlist, so it is not timed, and `spt_qrd` and `spt_rot` have no timing figure. The reduced build meets hold on that netlist. Its timing links the sixteen engines as liberty models checked against the flat engine netlist at its ports; the flat stitched analysis (`STA_ENGINE=netlist`) was not run because it needs about 16 GB. Fast-corner setup is not reported. |
| Netlist simulation | One top-level test passes on the synthesized reduced build at one engine (see Netlist simulation), not at full size. Its divergence from X was X pessimism of the gate models, and two engine changes made for netlist simulation remove it, so the replay from X passes on the engine netlist of the current RTL. `make netsim` still starts the replay from 0 and has not been run on that netlist, and the replay from X was run by hand against the recording of the RTL before those changes, which give the same ports. A later synthesis can form other cells that the models cannot resolve. `make netsim-synth` must be repeated whenever the reduced build's RTL changes. |
| Coverage | Only line and branch-arm coverage is collected, not toggle or expression coverage. The four-beat output element, the full output FIFO, a tenant's eight R slots in use and its 256 reorder entries in use are test-plan cover points (`c_output_four_beats`, `c_output_fifo_full`, `c_r_slots_full`, `c_reorder_full`) and were hit in the last `.ci/run`. |
| Verification gaps | Found while writing and running the tests, and not closed: the harness accepts `llr_tenant_ready` high in the cycle before or the cycle of a pick, where the rule needs the cycle before (the assertion `a_select_ready` checks the RTL exactly); the isolation runs release the hog's stall just before its reset write, so a few hog elements leave before the reset. No test fills the antenna ingress's table of eight channel counts for jobs that the channel stream closed first, whose bound of five entries in use rests on reasoning and on an assertion of `spt_ingress_ant_checker`. Overlapping AXI4-Lite accesses, counters read during a tenant reset, the ready bits from the first cycle of a reset and same-cycle collisions are tested (`top_axil_overlap`, `top_reset_counters`, `top_collisions` and their reduced counterparts). |
| Share after a reconfiguration | `top_tenant_reconfig` and `top_reduced_tenant_reconfig` pass at 0.953 and 0.958 of the weighted share in the last `.ci/run`, but the margin depends on the seed. The same run of the array build with `--seed=3` gave 0.945 in the window from cycle 23,117, and seeds 1 and 2 gave 0.956 to 0.961 in both builds, on the RTL before the egress read pipeline was changed. The enabled quotas add up to 160 contexts, and the reconfigured tenant (weight 3 of 6, quota 64) holds its whole quota at most refills, so a refill caps its saved credit and its contexts rather than its weight limit its share. |
