# Japonica-LBIST

Japonica-LBIST is an in-field logic BIST subsystem for automotive microcontrollers. It tests four
scan domains of 512 chains each, with chains of up to 256 flops, while the rest of the chip keeps
running. A scheduler fetches a test program over AXI4 and streams configuration, PRPG seeds and
golden signatures over a 32-bit packet ring to one endpoint per domain. Each endpoint isolates its
domain, shifts pseudo-random patterns in through clock enables, compacts and compresses the
responses, compares signatures per window and returns the domain to function through reset.
External scan-network access is locked behind a PRESENT-80 challenge-response unlock over JTAG.

This is release 1.0. It holds every feature of the requirements, and every target of the
Makefile was run on it (see Measured results and Known issues).

```
            APB4 --> jlb_regs <--------------+             OTP key, TRNG
                        | config, status     |                  |
 AXI4 (read) <--> jlb_sched --- verdicts ----+    JTAG --> jlb_auth (TAP, unlock engine)
                        | four request channels                 | external channel
                        v                                       v
                  jlb_snet_host --> node 0 --> node 1 --> node 2 --> node 3 --+
                        ^             |          |          |          |      |
                        +-------------+----------+----------+----------+------+
                                      v          v          v          v
                        jlb_domain x 4: jlb_snet_node, jlb_ep, jlb_dp (jlb_prpg, jlb_seq,
                                        jlb_mask, jlb_cmp), jlb_iso
                                      | scan in and out, scan enable, clock enable,
                                      v isolation and reset handshakes
                                 scan domain (outside the block)
```

## Features

- Test programs of 64-byte descriptors fetched by a read-only AXI4 manager (INCR bursts that
  never cross 4 KB, up to 16 bursts outstanding), with per-domain seed and golden queues. The
  read port and its count of owed beats are kept out of the controller reset, so beats still owed
  at a controller reset are drained before the next read.
- Admission in program order under a power budget register; key-on, key-off, timer and software
  triggers; abort from the safety manager, software or key-on.
- 32-bit packet ring with CRC-16, per-destination go-back-N replay (window 4), retries on CRC
  error and timeout, SYNC after a link error, bypass of a powered-down domain.
- Per domain: 64-bit ring-generator PRPG with a 512-chain phase shifter, reseeding at pattern
  boundaries with no lost cycle; shift divider 1 to 8; two at-speed capture pulses; static chain
  mask and per-pattern X-mask from a 32-bit mask PRPG; weight-3 space compactor; 64-bit MISR;
  cumulative or per-window compare; 8-entry fail FIFO for diagnosis.
- Isolation, reset and release handshakes with timeouts; isolation survives the controller reset
  and a power-down of the domain.
- IEEE 1149.1 TAP with a PRESENT-80 challenge-response unlock, lockout after three failures until
  power-on reset, and single-word ring access once unlocked.
- APB4 registers with byte parity, interrupts, fault collector alarms and counters of link
  errors and of requests failed by a domain power loss; C register header in `sw/jlb_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with `.f` file lists; `rtl/top/top.f` is the whole block; `rtl/chk/` holds the bound checkers |
| `dv/` | Testbenches (`dv/tb/<area>`, the gate-level bench in `dv/tb/gl`), the NumPy reference model (`dv/model`), the plant (`dv/plant`), formal proofs (`dv/formal`), coverage scripts (`dv/coverage`), mutant table and equivalence proofs (`dv/equiv`), test lists |
| `doc/` | Interface specification, verification plan and results, synthesis and layout results, design review |
| `sw/` | C register header |
| `syn/` | Timing constraints, layout settings and the sign-off report hook |
| `model/` | Murphi models of the ring replay protocol |
| `scripts/` | Test runner, lint, mutants, the sign-off report check and the constant-table generator |
| `tools/` | Everything specific to the team's EDA tools (see `tools/README.rst`) |

## Use

The CI entry is `bash .ci/run`. It creates a Python environment with the packages of
`dv/requirements.txt` (NumPy, kyupy and numba) and runs `make lint`, `make test`, `make elab`,
`make mutants`, `make formal` and `make coverage`, ending with a line `N passed, N failed`. The
targets run side by side on the cores that `nproc` reports: coverage, the proofs (on half the
cores), the tests, lint and the design read start at once, and the mutants start when the tests
have ended. Each target's log is shown when it has ended. The generated test inputs are shared
by the tests, mutants and coverage through `build/cases`, and are generated once. Tests
listed in `dv/known_failing.txt` run and are reported but not counted (the list is empty).
Tool-specific commands and options are kept in `tools/`, whose `README.rst` says which tool runs
each step.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | Every test of the `tests.txt` files named in the Makefile, on fixed seeds, with the bound checkers on, and the tests of `dv/tests_random_init.txt`, which rerun unit, ring, cluster and top tests with the flops of the named modules started from random two-state values |
| `make elab` | Design read by synthesis, refusing latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | The drawn RTL mutants of `dv/mutants.tsv` (38 rows), each on a copy against its test, or its equivalence proof or waiver. The proofs start first |
| `make formal` | SymbiYosys proofs of the FIFO, ring node, ring delivery (bounded), endpoint buffers, isolation handshakes, admission budget, compactor, MISR, handshake crossing and unlock engine, side by side on `FORMAL_JOBS` cores (all by default), longest first, each stopped and failed after 900 s |
| `make coverage` | Line and branch coverage in Verilator over the unit, cluster, ring and top tests, at least 90% per unit, and every cover point of the checkers hit |
| `make synth` | Synthesis of the block and its units at the slow corner (outside CI) |
| `make resets` | Synthesis of `jlb_top` and a query of its netlist that fails on a reset pin driven by anything but a reset port or a reset synchronizer, and on a `por_n` register fed by a register that `rst_n` clears asynchronously (outside CI) |
| `make model` | Murphi check of the ring replay protocol (outside CI, needs the Debian package `rumur`) |
| `make pnr` | Synthesis, layout of the whole `jlb_top` (not reduced, not split into units) at the WC and BC corners with its merged GDS, sign-off report check, equivalence proof of the routed netlist and gate-level runs (outside CI, about 30 minutes on four cores). `make pnr-synth`, `pnr-layout`, `pnr-check`, `pnr-eq` and `pnr-gl` run the parts |

## Measured results

The figures below are those of release 1.0. `make lint`, `make test`, `make elab`, `make mutants`,
`make formal` and `make coverage` ran once through `bash .ci/run` on a clean clone of the release.
`make synth` and `make pnr` ran on a revision whose RTL, constraints and layout settings equal the
release's (later commits changed only checkers, tests, proofs and documents). The synthesis
document gives the details of both. The reset changes made since then alter the RTL of the
scheduler, the unlock unit and the domain cluster. The synthesis document gives the figures of
`make synth` for those tops and of `make resets`, and `make pnr` was not rerun. document gives the details of both. The minimum port delays and the header strobe of the host
transmitter have changed since. `make synth` then ran on `jlb_top`, `jlb_auth` and `jlb_iso`
only, to check that the constraints are read, and `make pnr` was not run.

The run times of the CI targets were measured once more, each target run alone into its own
build folder, with the scripts of the release (before) and of this revision (after). The machine
has eight cores but was shared with other work throughout, with load averages between 4 and 85,
so the figures vary widely from run to run. In the after runs, `make test` reused the test
inputs that `make coverage` had generated into the same build folder, where the before run
generated them itself (about 3 minutes of its 336 s). All 16 lint runs, 193 tests, 30 mutants
and 21 proofs passed in the after runs, and `make coverage` gave the figures of the table below,
less the four lines removed from the host transmitter. `bash .ci/run` itself was not run on this
revision.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Pattern time, every L, D, S of the test plan | exactly `L*D + 2 + 2*S` | at most `L*D + 6` | `make test` (`cluster_timing_*`) |
| Reseed stalls, four domains, L = 32, D = 1, R = 1, memory latency 100 | 0 | 0 | `make test` (`top_reseed_stall`) |
| Verdict agreement with kyupy fault simulation, 300 sampled stuck-at faults | 300 of 300 | at least 99% | `make test` (`top_faults300`) |
| Host link load with back-to-back 3-word WRITEs | 1.00 words per cycle | 20 per 38 cycles needed | `make test` (`ring_throughput_1`) |
| Host link load, four domains reseeding every pattern, L = 32, D = 1, windows of 1, settle 0 and 2 | 82.4% and 73.4% | below 85% and 75% | `make test` (`top_link_s0_w1`, `top_link_s2_w1`) |
| Trigger to release of the domain in a periodic in-run test, L = 32, D = 1, S = 1, P = 64 | 2,465 to 2,485 cycles | within the bounds derived from the interface specification, 2,433 to 4,096 cycles | `make test` (`top_inrun_periodic`) |
| Fail log of 40 sessions with one sampled fault each, against the model's first failing windows | 289 entries, no mismatch | equal | `make test` (`top_diag_faults`) |
| Outputs of two devices with different keys, compared every cycle | no difference while both are locked | no difference | `make test` (`top_secrecy`) |
| Lint runs, tests, mutants, proofs | 16 of 16, 192 of 192 (no known failures), 30 of 30 (27 killed, 2 proved equivalent, 1 waived), 21 of 21 | all pass | `make lint`, `make test`, `make mutants`, `make formal` |
| RTL line and branch coverage, all units | 98.9% of lines, 97.8% of branches, every unit at least 93.8% | 90% per unit | `make coverage` |
| Cover points of the checkers hit | 101 of 101 (100 in the checkers, 1 in the in-run monitor) | all | `make coverage` |
| Worst setup slack, slow corner, 450 MHz `clk`, ideal clocks | `jlb_top` +201.9 ps, every unit alone at least +63.3 ps | no negative slack | `make synth` |
| Worst setup slack of `jlb_top` by the layout estimate of synthesis | +11 ps | no negative slack | `make synth` |
| Worst setup slack of `jlb_top`, 50 MHz `tck` and clock crossings | +1,946.4 ps | no negative slack | `make synth` |
| Cells and flops of `jlb_top` | 192,651 cells, 47,194 flops | none | `make synth` |
| Worst setup and hold slack of `jlb_top` after routing, WC | +149.6 ps, +52.0 ps | no negative slack | `make pnr` |
| Worst setup and hold slack of `jlb_top` after routing, BC | +928.2 ps, +23.2 ps | no negative slack | `make pnr` |
| Unrouted nets and router DRC violations of `jlb_top` | 0 and 0 | 0 and 0 | `make pnr` |
| Die, instances with fill, merged GDS of `jlb_top` | 246.1 um square, 452,067 instances, GDS of 268,434,556 bytes | GDS written, not empty | `make pnr` |
| Routed `jlb_top` against its RTL | equivalent | equivalent | `make pnr` |
| Control outputs of the synthesized `jlb_top` after reset from unknown state | all known | all known | `make pnr` |
| `top_keyoff_one` on the synthesized `jlb_top` | passed, verdict and measures equal to the RTL | same verdicts | `make pnr` |
| Run time of `make pnr`, four cores | 1,639 s | none | `make pnr` |
| Run time of `bash .ci/run`, release scripts, targets one after another | 37 min 25 s (`make coverage` 874 s, `make formal` about 10 min) | about 30 minutes | `.ci/run` |
| Run time of `make lint` alone, before and after the side-by-side scripts | 74 s, 79 s | none | `make lint` |
| Run time of `make test` alone, before and after | 336 s, 402 s | none | `make test` |
| Run time of `make elab` alone, before and after | under 1 s, under 1 s | none | `make elab` |
| Run time of `make mutants` alone, before and after | 537 s, 477 s | none | `make mutants` |
| Run time of `make formal` alone, before and after | 556 s, 539 s | none | `make formal` |
| Run time of `make coverage` alone, before and after | 2,200 s, 1,184 s | none | `make coverage` |

## Known issues

Each line is a feature not built, a missed target, a failing test that stays in the suite or a
weakness found by a probe or by reasoning. The verification document keeps the same list.

- The run time of `bash .ci/run` with its targets side by side was not measured, so the aim of
  about 30 minutes is not shown to be met. Each target alone was timed on a shared machine only.
  Its longest parts are the Verilator build of the top-level testbench, the top-level case
  generation (one process, about 3 minutes), the equivalence proof of M17 (about 5.6 minutes)
  and the node proof (169 s alone).
- Ring delivery is proved only by bounded runs for one-word WRITEs (depth 37 with corruption, 60 on
  a clean ring), and completion within a bound after corruption stops is not proved. The checkers
  hold no concurrent form of the proofs' link between a channel's request and the endpoint's write,
  nor of the completion bound.
- The proof that the endpoint buffers are never pushed while full has no concurrent form in the
  buffer checker, which checks only that such a push changes nothing.
- The budget rule is proved in its form at admission, and its standing form was not decided.
- The compactor proof uses an all-zero good response. With a free response the solvers do not decide
  it, so linearity in the sample rests on the compactor's structure and on the simulation checker.
- The request length proofs leave out a request cut by the controller reset in the unlock unit,
  whose wrapper gates valid with that reset two cycles before the engine's own reset arrives. The
  window proof assumes that the builder
  allocates only into a window with room, and the payload count on the ring is checked against
  the header in simulation only.
- `ring_queue_full_1` does not check literally that the resend of a dropped READ is executed
  once. It checks that every execution is claimed by a delivered copy of its READ and that no
  executed sequence number runs ahead of the expected one. Only destination 3 reaches the state,
  because destination 2 filled its queue without an in-sequence drop in the one run tried.
- Only `top_keyoff_one` runs on the synthesized netlist, without timing. The netlist wrapper
  offers the host and node probe points of the top-level testbench as idle signals, so cases that
  use the link, channel or status-flip probes cannot run at gate level.
- The equivalence proof of the routed netlist runs with the control rule off because of the two
  clocks, so glitches on clocks and resets and the clock crossings are not checked by it.
- The minimum port delays rest on clock insertion delays estimated from the library and the
  clock tree's fan-out, not on a clock tree report, and one value serves both corners, so hold
  repair at the slow corner still pads input paths. The hold buffer count under them awaits the
  next layout run. The last run, with a minimum delay of 0, inserted 36,667.
- The layout writes the merged GDS, but no DRC or LVS deck beyond the router's own checks is run on
  it.
- The TAP controller is reset by `trst_n` and `por_n` through one gate, waived from the reset
  structure rule because IEEE 1149.1 allows no release synchronizer in front of it.
- In the two cycles before its own reset asserts, the scheduler still samples the host and the
  register block, which `rst_n` clears at once. A read selected from such a partly reset
  state is counted and drained, and its AXI rules are checked only in simulation.
- The memory and repair outputs keep running until the second edge after `rst_n` asserts, so
  a memory write or a repair update can still be given in that time. At that edge a register
  loaded by the edge is cleared a moment later, which can give a short pulse on the output, and
  no check of the netlist looks for it.
- The reset structure query finds synchronizer flops by instance path and stage register name and
  does not judge the polarity of reset nets.
- `top_rst_handshake` shows that the read selected at the assertion of `rst_n` is issued and
  drained. Simulation cannot show the setup window hazard that the change removes.
- `make pnr` was not rerun after the reset changes, so the layout, equivalence and gate-level
  figures are those of release 1.0.
- `jlb_top` has about 47,000 flops in `make synth` against the roughly 30,000 that the
  architecture expects. The scheduler alone holds about 11,000.
- A request that fails with a link error may still have been applied at its endpoint, when the
  STATUS of its last attempt was lost. The scheduler then ends the session through the abort path.
- One STATUS carries the most severe response code of all writes applied since the previous STATUS,
  so a write's own code is exact only when it was the only write in that interval.
- The scheduler has no reseed stall counter register. Stalls are measured by the testbench from the
  clock enables.
- Sessions with two patterns shorter than the credit loop (for example L = 8, D = 1) stall at the
  third pattern (`top_short_preload`). No target is set for such sessions.
- The Murphi models leave out power loss, more than one destination and a corrupted destination
  field, which the ring testbench covers in simulation.
- Simulation shows no metastability, so the extra synchronizer flops of the clock crossing handshake
  and the freeze of the surviving isolation and lockout state are argued, not shown by a failing
  test.
- Mutant M08 is waived because no port can observe it (argued, not proved). M17 and M24 are proved
  equivalent.
- The plant's fault sample leaves out faults that change a shift cycle, because the kyupy model
  covers the capture cycles only.
- The IDCODE manufacturer field is zero and must be set by the integrator.
- The crossing's progress proof (`cdc_hs_progress`) is bounded to depth 68 with a clock ratio of
  at most one edge, so it covers the opening after the start-up reset only. A wedge after later
  resets is checked in simulation by the crossing checker and the crossing bench.
- The crossing's loss proof (`cdc_hs_loss`) took between 200 s and 537 s in three runs
  alone on a shared machine with a load average near 28, because the engine's time-outs depend
  on the load. A heavier load can take it past the 900 s limit of `make formal`.
- The top-level unlock pulse test places its pulses by the timing of the specification, with
  about ten cycles of margin on each side of the attempt's result.
- Reads outstanding, or an address presented, when `por_n` is asserted are forgotten. `por_n`
  must be asserted only with no read outstanding and ARVALID low, or together with a reset of
  the memory path, or late beats corrupt the first program.
