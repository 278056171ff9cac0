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
make formal                # SymbiYosys proofs of the deficit accounting and the reorder buffers
make mutants               # one-line RTL faults from dv/mutants/mutants.tsv, each on a copy
make coverage              # line and branch coverage of rtl/ and the test plan's cover points
make accuracy              # bit-exact model against exhaustive max-log, outside CI
make synth DESIGN=spt_tse  # OpenROAD flow synthesis of one unit on ASAP7, outside CI
make sta DESIGN=spt_tse    # setup at the slow corner and hold at the fast corner, outside CI
make synth DESIGN=spt_top_array  # spt_engine once, then the top around it as a black box
make sta DESIGN=spt_top_array    # timing of the top netlist stitched with the engine netlist
make netsim-synth          # the reduced build at NETSIM_ENGINES engines (default 1)
make netsim                # one harness test and a reset from X on that netlist, outside CI
make pnr DESIGN=spt_desc   # OpenROAD flow through routing, outside CI
.ci/run                    # what CI runs
```

CI runs `.ci/run`, which installs what it needs and calls `make lint`, `make elab`,
`make test VARIANT=array`, `make test VARIANT=reduced`, `make coverage`, `make formal` and
`make mutants`, closing with `N passed, N failed`. Tests listed in `dv/tests/known_issues.list`
are reported as KNOWN and do not fail the run, and one that passes while listed fails it.

The harness runs the requirements' scenario directly:

```
make harness VARIANT=array
./obj_dir/spt_harness --variant=array --tenants=4 --layers=4 --qam=64,64,64,64 --snr-db=20 --budget=128 --seed=11
```

## Results

Each figure names the command that measured it. Clock figures assume 384 MHz. On the last run,
`make test VARIANT=array` passed 48 tests with one known issue, and `make test VARIANT=reduced`
passed 36.

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Aggregate rate at the throughput condition (4 layers, 64-QAM, 20 dB, budget 128, L = 8, K = 15, four tenants backlogged) | at least 48 M elements/s | 59.6 M elements/s | `make test VARIANT=array` (`top_throughput`) |
| Engine utilization at that condition | at least 85 % | 88.1 % (mean 90.9 nodes an element) | the same |
| One tenant alone, budget-exhausting elements (budget 128 at 0 dB) | none stated | 48.0 M elements/s at 99.9 % utilization | the same (`top_lone_tenant`) |
| Worst share of a tenant beside a stalled hog, 100,000-cycle windows | at least 0.95 of its weighted share | 1.000 (7 windows) | the same (`top_isolation`) |
| Job latency beside the stalled hog against the hog idle | at most 1.10 | 1.007 to 1.016 | the same (`top_isolation`) |
| Reduced build at the throughput condition | at least 48 M elements/s, 85 % | 59.5 M elements/s, 88.2 % | `make test VARIANT=reduced` (`top_reduced_throughput`) |
| Reduced build beside a stalled hog | share at least 0.95, latency at most 1.10 | share 1.000, latency 1.021 to 1.028 | the same (`top_reduced_isolation`) |
| Job latency of a newly active tenant while another holds its full context quota with budget-512 elements | at most 1.10 | 1.014 | `make test VARIANT=array` (`top_no_lending`) |
| Worst share with one tenant at budget 65,536, then 128 | at least 0.95 | 1.000 (202 windows) | the same (`top_charge_spent`) |
| LLRs within 1 LSB of exhaustive max-log, unlimited budget, L = K = 16 (20,000 elements each of 4-layer 16-QAM and 2-layer 256-QAM, at 10, 15 and 20 dB, and 0 and 5 dB with clip 127) | at least 99 % of bits | 100 % of bits in every run | `make accuracy` (bit-exact model) |
| Hard decision equal to exhaustive ML, 4-layer 16-QAM, 15 dB, budget 128 | at least 99.5 % | 100 % | `make accuracy` (bit-exact model) |
| QR, 64 x 4 from group start to last write | at most 200 cycles | 187 cycles | `make unit UNIT=spt_qrd` |
| QR, 64 x 8 from group start to last write | at most 640 cycles | 472 cycles | `make unit UNIT=spt_qrd` |
| Rotation interval, n = 1 to 8 layers | one element every 4 cycles at 4 layers, every 8 at 8 | max(4, n) cycles at every n | `make unit UNIT=spt_rot` |
| QR share by compute cycles, 4-layer and 8-layer tenant, weights 1:1 and 1:3 | within 5 % of the weighted share | 0.503 and 0.251 for the 4-layer tenant | `unit_spt_qrd_share` in `make test VARIANT=array` |
| Engine expansions a cycle with all eight contexts held | none stated | 0.83 | `make unit UNIT=spt_engine` |
| `spt_tse` setup timing at the slow corner (ASAP7 RVT SS), synthesized netlist, no wires | no negative slack at 384 MHz | met, worst slack +173 ps (154,718 cells, 22,069 um^2) | `make synth DESIGN=spt_tse` then `make sta DESIGN=spt_tse` |
| Line and branch-arm coverage of `rtl/` over both builds' top-level tests | at least 90 %, every test-plan cover point hit | lines 99.2 %, branch arms 97.5 %, 38 of 38 cover points | `make coverage` |
| Mutants (30 one-line faults) | every one killed, proved equivalent or waived (at most two) | 29 killed, 1 proved equivalent by eqy, none waived | `make mutants` |

### Synthesis

The full-size design is synthesized hierarchically. `spt_engine` is synthesized once as its own
netlist, each top is synthesized around it as a black box (`SYNTH_BLACKBOXES=spt_engine`), and
`make sta` links the engine netlist under the sixteen engine instances of the top netlist. The
script `syn/sta_stitched.tcl` checks setup with the RVT SS libraries and hold with the RVT FF
libraries, with the separate minimum and maximum port delays of `syn/constraint.sdc`, and reports
the worst slack of the endpoints in each unit. Recovery and removal checks are off because the
reset tree is not buffered before placement. `ENGINE_WORK` names the folder of the engine netlist
when it differs from `SYN_WORK`.

Cells and area are from the synthesis statistics of each run and include the register-file macros
at their liberty area. Run times were taken on a shared 8-core machine under a load average near 35,
so they are far above those of an idle machine.

| Run | Cells | Area (um^2) | Macros | Run time | Peak memory | Command |
| --- | --- | --- | --- | --- | --- | --- |
| `spt_top_reduced` without its engines | 155,574 | 56,866 | 304 | 110 min | 0.99 GB | `make synth DESIGN=spt_top_reduced` |
| `spt_engine` (one of 16) | 237,278 | 36,721 | 79 | 45 min | 1.2 GB | `make synth DESIGN=spt_engine` |
| `spt_egress` | 27,589 | 23,373 | 96 | 28 min | 0.21 GB | `make synth DESIGN=spt_egress` |
| `spt_desc` | 14,583 | 6,298 | 56 | 2.3 min | 0.19 GB | `make synth DESIGN=spt_desc` |
| `spt_csr` | 13,797 | 1,913 | 0 | 3.5 min | 0.19 GB | `make synth DESIGN=spt_csr` |
| `spt_sched` | 13,455 | 1,665 | 0 | 2.8 min | 0.24 GB | `make synth DESIGN=spt_sched` |

Sixteen engines come to about 3.74 million cells and 581,000 um^2, so the reduced build is about
3.89 million cells and 638,000 um^2 in all.

The engine netlist alone, timed with the SDC's port delays on the engine ports, needs 1.1 GB in
OpenSTA. Its results at 384 MHz are below. The netlist was made before the constrained-search start
of `spt_rts` asked for its RAM read in the pick cycle, a change that only adds a state to the
condition of the registered read request.

| Unit in `spt_engine` | Setup worst slack, slow corner | Hold worst slack, fast corner | Command |
| --- | --- | --- | --- |
| `spt_tse` | +261.8 ps | -1.9 ps | `make sta DESIGN=spt_engine` |
| `spt_rts` | +300.3 ps | +19.1 ps | the same |
| `spt_llr` | +381.1 ps | +48.7 ps | the same |
| whole engine | +261.8 ps | -1.9 ps (total -2.7 ps) | the same |

### Netlist simulation

`make netsim-synth` synthesizes `spt_top_reduced` at `NETSIM_ENGINES` engines around the engine
netlist. `make netsim` first checks that the behavioural models of the `fakeregfile` macros in
`dv/netlist` have the ports of the platform's LEF and liberty views. It then builds the harness on
the stitched netlist and the platform's RVT cell models (`*RVT*.v` and `empty.v`) and runs one
top-level test against the model (`NETSIM_TEST`), and runs `dv/netlist/tb_netlist_reset.sv` in
Icarus. That bench starts every flop at X, holds `rst_n` low for 16 cycles, and fails on any X or Z
on a ready, valid, `irq` or tenant-ready output, or on one that is not low in reset. After 256
checked cycles it reads the ID register and compares it with the specification's value.

`make formal` proves the deficit accounting and the one-quantum cap of the scheduler without a
bound at two tenants, and the reorder buffers' order and completeness to a depth of 16 cycles.
The bit-exact model itself passes its self-tests (`make model`), and the floating-point model's
sorted QR agrees with scipy.linalg (`python3 dv/float/test_float.py`).

## Known issues

Tests that fail stay in the suite and are listed in `dv/tests/known_issues.list`, which the test
runner reads. Targets missed and checks not run are listed here.

| Item | Status |
| --- | --- |
| `top_frontend_share` | Fails (0.83 of half the front-end cycles for the 8-layer tenant, needs 0.95). At its load the load bus, not the front end, limits the rate, so the run cannot show the front-end share. `unit_spt_qrd_share` and `unit_spt_rot` show it at each unit. |
| Layout | `make pnr DESIGN=spt_desc` (14,583 cells after synthesis and 56 `fakeregfile_32x46` macros) routes every net with no router DRC violation and meets setup at the slow corner (worst slack +553 ps), but two hold endpoints fail at the fast corner, worst -0.98 ps, at the write port of a `fakeregfile_32x46` macro. The other units and the full design have not been taken through the layout flow. |
| Full-size synthesis | `spt_top_array` has no netlist. On the shared machine its first run was killed by the out-of-memory killer at 4.9 GB after 12 minutes, in the coarse optimization passes, and the rerun was stopped by a termination signal in the technology-mapping passes after about 100 minutes. The `spt_top_reduced` netlist is written. The flow's database step after it fails because OpenSTA cannot parse the parameter that yosys writes on the engine black box, so `make synth` of a top now stops at the netlist, and `make sta` and `make netsim` remove that parameter first. Per-unit runs of `spt_rstore`, `spt_ingress`, `spt_qrd`, `spt_rot`, `spt_rts` and `spt_llr` have not been made. |
| Full-size timing | `make sta` of the stitched netlists has not been run for either build. The engine alone needs 1.1 GB in OpenSTA, so a stitched top needs roughly 16 GB, which the shared machine did not have free. |
| `spt_rts` setup | Met at the slow corner (+300.3 ps) in `make sta DESIGN=spt_engine`. The lambda RAM read address used to fail by 1170.5 ps, because it crossed a chain of 32 buffers (1.65 ns) and ended in one AO221 gate driving 52 `fakeregfile_32x46` address pins (1.71 ns). The read request is now registered one cycle ahead of the macros. The RAM is split into four groups of 13 macros, and each group has its own kept copy of the read-request and context registers, so no net drives more than 13 address pins. A constrained-search start asks for its read in the pick cycle, so the sequencer keeps its cycle count, and the LLR's row arrives one cycle later than before. The netlist has not been synthesized again since that last change. |
| `spt_tse` hold | Fails at the fast corner by 1.9 ps at the write port of a `fakeregfile_128x64` macro of the leaf list (`u_path_ram`), whose hold time is 50 ps. Hold buffering in the layout flow is expected to fix it. |
| Netlist simulation | `make netsim-synth` and `make netsim` are written, but the netlist has not been run through the harness test or the reset from X in Icarus. The harness runs the netlist in Verilator because Verilator 5.052 accepts the platform's UDP cell models. |
| CI time | The last `.ci/run` took 42 minutes on an 8-core machine, in a fresh clone whose compiler cache held part of an interrupted earlier run, so a cold run takes longer. The aim is half an hour. Most of it is Verilator builds: the two harnesses, the two coverage harnesses and a harness rebuild for each top-level mutant. |
| Coverage | Only line and branch-arm coverage is collected, not toggle or expression coverage. Four cover points of the unit checkers, outside the test plan's list, are never hit: a four-beat output element (`c_long`, 8 layers of 256-QAM), a full output FIFO, all eight R slots of tenant 0 in use, and all 256 reorder entries of tenant 0 in use. `doc/verification.rst` lists the uncovered branches and the stimulus each needs. |
| Vector credits | The store signals a vector entry's pop at issue but reads the entry up to 13 cycles later, so the reduced build's intake holds each returned credit for 12 cycles. The rotation relies on its own write latency for the same rule. The store's checker asserts that an issued entry is read before it is rewritten, and no test has fired it, but returning the credit at the read would remove the hazard for both writers. |
| Context count | No register shows how many engine contexts a tenant holds, so `top_no_lending` checks the no-lending rule through job latency only. |
| `spt_ram_sp` | The one-port RAM wrapper is linted but no unit of either build instantiates it. |
