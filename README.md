# Japonica-LBIST

Japonica-LBIST is an in-field logic BIST subsystem for automotive microcontrollers. It tests four
scan domains of 512 chains each, with chains of up to 256 flops, while the rest of the chip keeps
running. A scheduler fetches a test program over AXI4 and streams configuration, PRPG seeds and
golden signatures over a 32-bit packet ring to one endpoint per domain. Each endpoint isolates its
domain, shifts pseudo-random patterns in through clock enables, compacts and compresses the
responses, compares signatures per window and returns the domain to function through reset.
Each domain also has a March engine for its embedded SRAMs and a controller that loads their
repair registers from a fuse image. Domains built from one netlist, such as the two cores of a
lockstep pair, can be tested as a group. The scheduler then reads the tables once and sends them
once over the ring, and every member applies them and runs its own session. A logic session
launches its at-speed transitions either on capture or on the last shift pulse (launch on shift),
for transition test. A diagnosis session can also capture which chains failed in each failing
window. The compare unit keeps the parity of every chain over each window, and the scheduler
reads it with the fail entry and XORs it with a fault-free chain table in memory into a 512-bit
failing-chain vector, which software reads from a chain log beside the fail log. External
scan-network access is locked behind a PRESENT-80 challenge-response unlock over JTAG.

This is release 1.4.1. It holds the features of release 1.4, which added failing-chain capture to
release 1.3, with a port environment and electrical checks in sign-off.
Measured results and Known issues say which targets have run on it.

```
            APB4 --> jlb_regs <--------------+             OTP key, TRNG
                        | config, status     |                  |
 AXI4 (read) <--> jlb_sched --- verdicts ----+    JTAG --> jlb_auth (TAP, unlock engine)
 fuse shadow valid -->  | four request channels, group channel  | external channel
                        v                                       v
                  jlb_snet_host --> node 0 --> node 1 --> node 2 --> node 3 --+
                        ^             |          |          |          |      |
                        +-------------+----------+----------+----------+------+
                                      v          v          v          v
                        jlb_domain x 4: jlb_snet_node, jlb_ep, jlb_dp (jlb_prpg, jlb_seq,
                                        jlb_mask, jlb_cmp), jlb_mbist, jlb_bisr, jlb_iso
                          |                         |                        |  repair done -->
                          | scan in and out, scan   | memory test bus        |  chip reset
                          | enable, clock enable,   | (select, address,      |  controller
                          | isolation and reset     | read, write, data)     | repair chain (shift,
                          v handshakes              v                        v update, serial in, out)
                   scan domain (outside)     memory collars (outside)  collar repair registers
```

## Features

- Test programs of 64-byte descriptors fetched by a read-only AXI4 manager (INCR bursts that
  never cross 4 KB, up to 16 bursts outstanding), with per-domain seed and golden queues. The
  read port and its count of owed beats are kept out of the controller reset, so beats still owed
  at a controller reset are drained before the next read.
- Admission in program order under a power budget register; key-on, key-off, timer and software
  triggers; abort from the safety manager, software or key-on.
- 32-bit packet ring with CRC-16, per-destination go-back-N replay (window 4), retries on CRC
  error and timeout, SYNC after a link error, bypass of a powered-down domain. An endpoint takes
  no request before its first SYNC (or GSYNC for group writes), and the first SYNC or GSYNC
  after a power loss waits for the response timeout, so no packet from before the loss is
  applied or counted.
- Group sessions of two to four identical domains, named by a member mask in the LOGIC or MEMORY
  descriptor. One group context reads the seed, golden and mask tables or the setup block once
  and sends them as group writes (GWRITE, with GSYNC to open the group sequence space), which
  every member applies. The member with the highest node number takes a group packet off the
  ring. Each member keeps its own isolation, verdict, fail log entries and weight.
- Members wait after isolation for a GO write and start within a few cycles of each other. Seed
  and golden refills follow the credits of the slowest member still in the group. A member that
  ends early (an isolation timeout, for example) leaves the group and the others run on. A group
  link error, a table read error or a member's power loss ends every member with ERROR, and an
  abort stops the group and every member.
- A group whose weight times members exceeds the budget is skipped with ERROR, and one with a
  powered-down member is skipped as not run, so neither blocks the program. `GROUP_STATUS` and
  `GROUP_LINK_ERRORS` show the group context and the group channel to software.
- Per domain: 64-bit ring-generator PRPG with a 512-chain phase shifter, reseeding at pattern
  boundaries with no lost cycle; shift divider 1 to 8; static chain mask and per-pattern X-mask
  from a 32-bit mask PRPG; weight-3 space compactor; 64-bit MISR; cumulative or per-window
  compare; 8-entry fail FIFO for diagnosis.
- Two launch modes per logic session, chosen in the descriptor: launch on capture, with two
  at-speed pulses after the shift (pattern time `L*D + 2 + 2*S`), and launch on shift, where the
  last shift pulse launches and a single capture pulse with scan enable low follows exactly one
  cycle later at every divider (pattern time `(L-1)*D + 2 + S`). Reseeding costs no cycle in
  either mode, also with a settle of 0.
- The `jlb_top` parameter `ScanEnOneCycle` names the domains whose scan enable settles in one
  clock period. For any other domain the scheduler skips a launch-on-shift or settle 0
  descriptor with ERROR, counted in `LAUNCH_SKIPS`, and the endpoint refuses such a START with
  `RESP_SCAN_EN` by any route, JTAG included. `SCAN_EN_ONE_CYCLE` shows the parameter.
- Failing-chain capture, turned on by a chain capture bit in the LOGIC descriptor, which also
  gives the address of a chain table with one 64-byte entry of fault-free chain parities per
  window. A MEMORY descriptor with the bit is skipped with ERROR.
- Per-window chain parity in the compare unit: a 512-bit register takes the observed unload bits
  of every chain (after the static mask and X-mask) and restarts at every window with no lost
  cycle, in both window modes and launch modes. The parity of a failing window goes to a 2-entry
  chain buffer that is paired with the fail FIFO, each fail entry carrying a chain flag, and the
  fail remove takes both. START empties the chain buffer with the fail FIFO.
- In a chain capture session the window compare waits while the chain buffer is full, and the
  sequencer starts a window-ending shift phase beside a waiting compare only while the chain
  buffer holds fewer than 2 entries. The wait falls after the trailing settle with the clock
  enables low, so no snapshot is overwritten, the signatures do not change and the fail FIFO
  never overflows.
- Endpoint chain registers: the chain flag in `EP_FAIL_HEAD0[28]`, the parity of the fail head at
  `EP_CHAIN0` to `EP_CHAIN15` and the chain count in `EP_BUFFERS[21:20]`, read by the scheduler
  and by an unlocked tester alike.
- Chain drain in the scheduler: a flagged entry is completed by one 8-beat read of its chain table
  entry and four READs of the chain registers, and is pushed to the register block with the XOR
  of both as its vector before it is removed. An AXI error on the table read logs the entry
  without its vector and changes no verdict, in a group session neither. An error on a chain READ
  takes the abort path with ERROR before the session's ENDED and stops the drain after it, and an
  abort stops the drain with nothing pushed.
- A 4-entry chain log of 512-bit vectors in the register block beside the fail log, shown at
  `CHAIN_LOG0` to `CHAIN_LOG15`, with its level and overflow in `CHAIN_STATUS` and the
  `CHAIN_OVERFLOW` interrupt. One decision takes an entry and its vector, so a vector is kept only
  with its entry, and a full chain log drops the vector, never the entry.
- `abort_req` or the software abort while no program runs aborts every endpoint busy with a session
  that the scheduler did not admit, such as a chain capture session started over JTAG and left
  undrained. The session ends with ABORT through reset and release, with no report.
- Isolation, reset and release handshakes with timeouts; isolation survives the controller reset
  and a power-down of the domain.
- IEEE 1149.1 TAP with a PRESENT-80 challenge-response unlock, lockout after three failures until
  power-on reset, and single-word ring access once unlocked.
- APB4 registers with byte parity, interrupts, fault collector alarms and counters of link
  errors and of requests failed by a domain power loss; C register header in `sw/jlb_regs.h`.
- Memory BIST per domain of up to 8 SRAMs (1 to 65,536 words, 1 to 64 bits, read latency 1 to
  4) through a shared memory test bus: programmable March algorithms of up to 8 elements of 1 to
  6 operations (MATS+, March C-, March SS, March LR), four backgrounds, one operation per cycle,
  sticky per-memory fail flags, a saturating failing read count and an 8-entry memory fail log.
- Repair loading per domain: a 512-bit image shifted into the collars' serial repair chain,
  read back and compared end to end before a single update strobe. Repairs run at `por_n`,
  after `rst_n` and when a domain's power returns, ahead of the program and with no software
  when enabled by the `jlb_top` parameters. Each table entry is checked by CRC-32, requests wait
  for fuse shadow valid, and a repair done output per domain holds the domain's function.
- Reset structure: the scheduler, the unlock engine, the TAP and each domain cluster take
  `rst_n` and `por_n` through reset synchronizers, so no register kept on `por_n` sees a
  controller reset assert inside its setup window, and the handshake crossing settles both
  sides after a reset of either. `make resets` checks the structure in the netlist.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with `.f` file lists (`rtl/mbist` holds the March engine and repair chain controller); `rtl/top/top.f` is the whole block; `rtl/chk/` holds the bound checkers |
| `dv/` | Testbenches (`dv/tb/<area>`, the gate-level bench in `dv/tb/gl`, the March engine and repair chain benches in `dv/tb/mbist`, the collar and SRAM model bench in `dv/tb/memmodel`), the NumPy reference model (`dv/model`), the plant (`dv/plant`), formal proofs (`dv/formal`), coverage scripts (`dv/coverage`), mutant table and equivalence proofs (`dv/equiv`), test lists |
| `doc/` | Interface specification, verification plan and results, synthesis and layout results, design review |
| `sw/` | C register header |
| `syn/` | Timing constraints, layout settings and the sign-off report hook |
| `model/` | Murphi models of the ring replay protocol and the group stream |
| `scripts/` | Test runner, lint, mutants, the sign-off report check and the constant-table generator |
| `tools/` | Everything specific to the team's EDA tools (see `tools/README.rst`) |

## Use

The CI entry is `bash .ci/run`. It creates a Python environment with the packages of
`dv/requirements.txt` (NumPy, kyupy and numba) and runs `make lint`, `make test`, `make elab`,
`make mutants`, `make formal` and `make coverage`, ending with a line `N passed, N failed`. The
targets run side by side on the cores that `nproc` reports: coverage, the proofs (on half the
cores), the tests, lint and the design read start at once, and the mutants start when the tests
have ended. The tests, coverage and mutants run at a lower priority, so that the proofs, each
stopped after 900 s, keep their cores. Each target's log is shown when it has ended. The generated test inputs are shared
by the tests, mutants and coverage through `build/cases`, and are generated once. Tests
listed in `dv/known_failing.txt` run and are reported but not counted (none at present).
Tool-specific commands and options are kept in `tools/`, whose `README.rst` says which tool runs
each step.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | Every test of the `tests.txt` files named in the Makefile, on fixed seeds, with the bound checkers on, and the tests of `dv/tests_random_init.txt`, which rerun unit, ring, cluster and top tests with the flops of the named modules started from random two-state values |
| `make elab` | Design read by synthesis, refusing latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | The drawn RTL mutants of `dv/mutants.tsv` (67 rows), `MUTANT_JOBS` at a time, each on a copy against its test, or its equivalence proof or waiver. The proofs start first |
| `make formal` | SymbiYosys proofs of the FIFO, ring node, ring delivery and group delivery (bounded), endpoint buffers, isolation handshakes, admission with its budget, the repair and MEMORY rules and the launch rule, compactor, MISR, handshake crossing, unlock engine, request lengths, the March engine's address order (bounded), the repair update rule, the saturating fail count, the launch-on-shift sequence of the sequencer (bounded) and the chain buffer pairing of the sequencer and compare unit (bounded), side by side on `FORMAL_JOBS` cores (all by default), longest first, each stopped and failed after 900 s |
| `make coverage` | Line and branch coverage in Verilator over the unit, cluster, ring and top tests, at least 90% per unit, and every cover point of the checkers and testbenches hit. `COVERAGE_JOBS` sets its cores (all by default) |
| `make synth` | Synthesis of the block and its units at the slow corner (outside CI) |
| `make resets` | Synthesis of `jlb_top` and a query of its netlist that fails on a reset pin driven by anything but a reset port or a reset synchronizer, and on a `por_n` register fed by a register that `rst_n` clears asynchronously (outside CI) |
| `make model` | Murphi checks of the ring replay protocol and of the group stream (outside CI, needs the Debian package `rumur`) |
| `make pnr` | Synthesis, layout of the whole `jlb_top` (not reduced, not split into units) at the WC and BC corners with its merged GDS, sign-off report check (timing, clock leaves, slew, capacitance and fan-out limits, routing), equivalence proof of the routed netlist and gate-level runs (outside CI). `make pnr-synth`, `pnr-layout`, `pnr-check`, `pnr-eq` and `pnr-gl` run the parts |

## Measured results

The figures are listed below, each with the make target that measured it. Every row was measured on
release 1.4.1 except the `make model` row, which is release 1.2's. The rows of `make lint`,
`make test`, `make elab`, `make mutants`, `make formal` and `make coverage` come from the final CI
run: `bash .ci/run` on a clean clone of the final code revision, whose later changes are to
documents only, with an empty `HOME`, on eight cores with nothing else running, in which every
target passed. The figures of the `make test` rows equal those of release 1.4. `make synth`,
`make resets` and `make pnr` ran on the final RTL and constraints beside CI runs. The final report
and GDS merge of `make pnr` ran again alone on its routed layout, and its gate-level step as
`make pnr-gl` on its netlist. `make model` did not run on releases 1.3 to 1.4.1, because the ring
protocol and its models are those of release 1.2. The synthesis document gives the details of
`make synth`, `make resets` and `make pnr`, and the verification document those of the other
targets.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Pattern time, every L, D, S of the test plan, launch on capture | exactly `L*D + 2 + 2*S` (120 of 120 settings) | at most `L*D + 6` | `make test` (`cluster_timing_*`) |
| Pattern time, every L, D, S of the test plan, launch on shift | exactly `(L-1)*D + 2 + S` (120 of 120 settings) | at most `L*D + 6` | `make test` (`cluster_los_timing_*`) |
| Reseed stalls, four domains, L = 32, D = 1, R = 1, memory latency 100 | 0 | 0 | `make test` (`top_reseed_stall`) |
| Verdict agreement with kyupy fault simulation, 300 sampled stuck-at faults | 300 of 300 | at least 99% | `make test` (`top_faults300`) |
| Verdict agreement with the model's kyupy simulation, 300 sampled transition faults (150 slow-to-rise, 150 slow-to-fall) in launch-on-shift sessions | 300 of 300 (226 detected) | at least 99% | `make test` (`top_los_tfaults300`) |
| Verdict agreement with the model's kyupy simulation, 100 sampled transition faults in launch-on-capture sessions (50 with D + S of 1, 50 of 2) | 100 of 100 (72 detected) | at least 99% | `make test` (`top_loc_tfaults100`) |
| Fail logs of launch-on-shift diagnosis sessions with one transition fault each, windows of one pattern, against the model's first failing windows | 40 sessions alone (126 entries) and 32 group members (144 entries), no mismatch | equal | `make test` (`top_los_diag`, `top_los_diag_group`) |
| Reseed stalls, four domains, L = 32, D = 1, R = 1, launch on shift, windows of 1, settle 0 and 2 | 0 (pattern time 33 and 35 cycles) | 0 | `make test` (`top_los_stall_s0`, `top_los_stall_s2`) |
| Host link and node 3 to host link load in the same runs | 84.8% and 56.7% at settle 0, 79.9% and 65.5% at settle 2 | 84.8% and 72.7%, 80.0% and 68.6% by the architecture's budget | `make test` (`top_los_stall_s0`, `top_los_stall_s2`) |
| Host link load with back-to-back 3-word WRITEs | 0.952 words per cycle, no idle cycle between words | 20 words per 38 cycles needed | `make test` (`ring_throughput_1`) |
| Host link load, four domains reseeding every pattern, L = 32, D = 1, windows of 1, settle 0 and 2 | 82.4% and 73.4% | below 85% and 75% | `make test` (`top_link_s0_w1`, `top_link_s2_w1`) |
| Reseed stalls of each member, group of four, L = 32, D = 1, R = 1, windows of 1, settle 0 and 2 | 0 | 0 | `make test` (`top_group_load_s0`, `top_group_load_s2`) |
| Host-to-node 0 link load of the group of four against the same four sessions run one per domain, settle 0 and 2 | 20.8% against 82.5% (ratio 0.252) and 18.5% against 73.6% (ratio 0.251) | at most one third | `make test` (`top_group_load_s0`, `top_group_load_s2`) |
| Node 3 to host link load with the group of four, settle 0 and 2 | 70.7% and 63.1% | below 85% and 75% | `make test` (`top_group_load_s0`, `top_group_load_s2`) |
| Trigger to release of domain 0 in a periodic in-run test, L = 32, D = 1, S = 1, P = 64 | 2,465 to 2,467 cycles | 2,433 to 4,096 cycles, from the interface specification | `make test` (`top_inrun_periodic`) |
| Fail log of 40 sessions with one sampled fault each, against the model's first failing windows | 273 entries, no mismatch | equal | `make test` (`top_diag_faults`) |
| Outputs of two devices with different keys, compared every cycle | no difference in 39,012 locked cycles | no difference while both are locked | `make test` (`top_secrecy`) |
| Memory session time, March C-, one background, 1,024 words, read latency 3 | 10,246 cycles | equal to the specification's formula (10,246 cycles) | `make test` (`top_mem_time`) |
| Memory campaign of 56 faults, 14 of each class: verdicts, `MEM_FLAGS` and fail records against the model | 56 verdicts, 56 `MEM_FLAGS` reads and 186 fail records, all equal | every one equal to the model's | `make test` (`top_mem_campaign`) |
| Lint runs, tests, proofs | 20 of 20, 528 of 528 (no known failures), 30 of 30 | all pass | `make lint`, `make test`, `make formal` |
| Murphi model checks of release 1.2 (not run on releases 1.3 to 1.4.1, whose ring protocol is unchanged): destination replay with windows of 2 and 3, host pipeline, four group models (two groups with a corrupted GSYNC and mask changes, power loss, destination stream beside the group, both), and seven of the host pipeline with the group window (no faults, one fault without the progress check, one fault with it and both members in every group request, two faults over the seq wrap, three with a power loss) | 14 of 14 without error, 19 min 33 s on two threads, at most 126 s each | each within 5 minutes | `make model` |
| Mutants, all rows | 67 of 67 (62 killed, 4 proved equivalent, 1 waived with its reason) | all pass | `make mutants` |
| RTL line and branch coverage, all units | every unit at least 93.2% of lines and branches (lowest: `auth` branches), 98.4% of lines and 98.3% of branches in all, over 501 of 501 runs | 90% per unit | `make coverage` |
| Cover points hit, in the checkers, the in-run monitor and the testbench cover include | 282 of 282, over the same 501 runs. `c_chain_push_and_remove` of `jlb_cmp_chk` is hit 59 times, counted with the unit testbench `tb_cmp_chain` in `cov_cmp_chain_1` and `cov_cmp_chain_2`, and `c_entry_dropped_fail_log_clear` of `jlb_regs_chk` twice | all | `make coverage` |
| Worst setup slack, slow corner, 450 MHz `clk` and 50 MHz `tck`, `jlb_top` and each unit | `jlb_top` +73.4 ps on `clk` (+35 ps by the layout estimate) and +1,935.0 ps on `tck`. Every unit alone at least +3.6 ps ideal and +5 ps by the estimate, except the scheduler built alone, -10.2 ps ideal and +104 ps by the estimate on a path from an input port (Known issues) | no negative slack | `make synth` |
| Cells and flops of `jlb_top` | 310,201 cells, 71,673 flops | none | `make synth` |
| Reset structure query of `jlb_top` | 22,175 reset and set pins and 6,859 `por_n` register input sources, none refused, 79 TAP pins waived | no refused reset or `por_n` input source apart from the waived TAP reset | `make resets` |
| Worst setup and hold slack of `jlb_top` after routing, WC and BC, with the minimum output delays taken against the clock arrival at each corner | WC +588.1 ps and +16.6 ps, BC +1,078.4 ps and +19.7 ps | no negative slack | `make pnr` |
| Unrouted nets and router DRC violations of `jlb_top` | 0 and 0 | 0 and 0 | `make pnr` |
| Pins over the max-slew, max-capacitance and max-fanout limits of `jlb_top` after routing, either corner, with a driving buffer on every input and 20 fF on every output | 0, 0 and 0 (worst slack +60.0 ps, +10.3 fF and 0 loads) | 0, 0 and 0 | `make pnr` |
| Latest clock leaf behind the reference register of the output minimum delays, WC and BC | `clk` 55.2 ps and 34.9 ps, `tck` 12.8 ps and 8.3 ps | at most 60 ps on `clk` and 20 ps on `tck`, as the constraints assume | `make pnr` |
| Hold buffers of `jlb_top` with the minimum port delays | 40,303 (36,541 and 3,762 in the two repair passes) | none | `make pnr` |
| Die, instances with fill, merged GDS of `jlb_top` | 312.6 um square, 734,253 instances, GDS of 438,682,352 bytes | GDS written, not empty | `make pnr` |
| Routed `jlb_top` against its RTL | equivalent | equivalent | `make pnr` |
| Control outputs of the synthesized `jlb_top` after reset from unknown state, and `top_keyoff_one`, 16 group cases, 8 launch-on-shift cases and 2 chain capture cases on it | all known, the 455 verdicts and 438 measures of the 27 tests equal to the RTL | all known, same verdicts as the RTL | `make pnr` |
| Run time of `make pnr`, four cores, beside continuous integration runs | 168.3 s for synthesis, 1,099 s for the layout steps by the flow's logs (253 s of them for the GDS merge), 273 s for the equivalence proof and 978 s for the gate-level step | none | `make pnr` |
| Run time of `bash .ci/run`, targets side by side, eight cores | 867 s (14.5 minutes): lint 53 s, test 429 s, elab 0 s, formal 193 s, mutants 234 s after the tests, coverage 867 s | about 30 minutes | `bash .ci/run` |
| Fail log entries and failing-chain vectors of chain capture diagnosis sessions, 40 sampled stuck-at faults and 40 sampled transition faults in launch-on-shift sessions, windows of one pattern, drained as software would | 358 of 358 stuck-at entries and 112 of 112 transition entries logged with their vectors, each equal to the model's, one table read per entry | every entry and vector equal to the model's | `make test` (`top_chain_faults_sa`, `top_chain_faults_los`) |
| Reseed stalls and signatures, four fault-free domains with chain capture on, L = 32, D = 1, R = 1, W = 1, settle 0 and 2, and host link load in the same runs | 0 stalls, every window passing on the model's goldens with chain capture on and off, host link 82.4% at settle 0 and 73.4% at settle 2 (node 3 to host 63.2% and 59.5%) | 0 stalls, signatures equal to those with chain capture off, link load below 85% and 75% | `make test` (`top_chain_link_s0`, `top_chain_link_s2`) |
| Chain parity of every window in a domain cluster, every L, D, S of the test plan, launch on capture and launch on shift | 121 chain capture sessions in each launch mode (the 120 settings and a fault-free session), 249 vectors in launch on capture and 288 in launch on shift, each equal to the model's | every vector equal to the model's | `make test` (`cluster_chain_loc`, `cluster_chain_los`) |
| Chain buffer pairing of the sequencer and compare unit, bounded at depth 32 | pass, 153 s beside the other targets | pass | `make formal` (`chain_pairing`) |

## Known issues

Each line is a feature not built, a missed target, a failing test that stays in the suite or a
weakness found by a probe or by reasoning. The verification document keeps the same list.

- `jlb_sched` built alone misses the ideal-clock figure of `make synth` by 10.2 ps, on a path
  from the group channel completion port, with an input delay of 30% of the period, into the
  write pointer of the group completion FIFO. It is at +104 ps by the layout estimate. In
  `jlb_top` the path starts at flops of the ring host, and the block meets 450 MHz in synthesis
  (+73.4 ps) and after routing. The figure of this path moves by tens of picoseconds with small
  changes elsewhere in the scheduler.
- The minimum input delays take the smallest clock latency of the fast corner at both corners
  (180 ps on `clk`, 50 ps on `tck`), so hold repair at the slow corner, where the leaves of `clk`
  lie at 388 to 451 ps, still pads input paths. The minimum output delays add the largest hold
  time of the slow corner (74 ps) at both corners, about 40 ps more than the fast corner needs.
  Together they cost 40,303 hold buffers in `make pnr`.
- The test runner takes the reason it prints for a failed test from the first line with "rror"
  or "TEST FAILED", so a run that fails only on a concurrent assertion, whose simulator message
  starts with "ERROR:", can show a MEASURE line or "TEST PASSED" as its reason. The run is still
  counted as failed from the simulator's exit code.
- `ring_group_power_inside_1` and `_2` never take node 0 as the node whose power changes inside a
  packet, because its input comes straight from the bench's host process on the edge that also
  times the power change.
- The status poll check of `top_poll_quiet_sweep` reads the host's status port inside the design,
  so that test cannot run at gate level.
- `top_reset_rst` checks `dom_rst_req` low and `dom_iso_req` and `dom_repair_done` unchanged from
  the first edge after the assertion, and `top_reset_pwr` checks `dom_iso_req` unchanged from the
  fourth edge after the pin falls. The specification lets `dom_rst_req` fall up to the fifth edge
  and `dom_iso_req` change up to the third after `rst_n` asserts, and `dom_iso_req` change up to the
  fifth after the pin falls. Both pass, but a legal case such as `rst_n` during a reset handshake
  would fail them.
- At the slow corner the leaves of `clk` span 62.3 ps after routing, more than the 60 ps leaf
  spread that the minimum output delays assume. The sign-off check measures from the reference
  register, which lies 7 ps after the earliest leaf, so it passes with 4.8 ps to spare, and a
  layout that moved that register could fail it.
- The layout writes the merged GDS, but no DRC or LVS deck beyond the router's own checks is run
  on it.
- The equivalence proof of the routed netlist runs with the control rule off because of the two
  clocks, so glitches on clocks and resets and the clock crossings are not checked by it.
- Only `top_keyoff_one`, 16 of the 28 group cases, 8 launch-on-shift cases and the chain
  capture cases `top_chain_last_pattern` and `top_chain_every_s2` run on the synthesized
  netlist, without timing. The netlist wrapper drives the ring link, endpoint receive, controller reset and
  program end probes from the netlist's registers, but a force on a probe does not reach the
  netlist, and the channel, scheduler and endpoint abort probes stay idle. The group cases with
  ring CRC errors, the lost STATUS, BR-1 and BR-2, `top_group_error_abort`,
  `top_group_leave_before_start` and `top_group_leave_after_start` therefore cannot run at
  gate level, and no other top-level test has been tried there.
- `jlb_top` holds more flops than the roughly 30,000 that the architecture expects (71,673 in
  `make synth`).
- The TAP controller is reset by `trst_n` and the `tck` synchronizer output of `por_n` through
  one gate, waived from the reset structure rule because IEEE 1149.1 allows no release
  synchronizer in front of it.
- In the two cycles before its own reset asserts, the scheduler still samples the host and the
  register block, which `rst_n` clears at once. A read selected from that state is counted and
  drained, and its AXI rules are checked only in simulation.
- The memory and repair outputs keep running until the second clock edge after `rst_n`
  asserts, so a memory write or a whole repair update, which sets `dom_repair_done`, can still
  happen in that time.
- At that second edge a register loaded by the edge is cleared a moment later, which can give a
  short pulse on an output. No netlist check looks for it.
- That `jlb_iso` cannot raise `dom_iso_req` from the endpoint requests it sees at their reset
  values in its last update edge is argued in the specification, not proved or tested.
- The reset structure query finds synchronizer flops by instance path and stage register name,
  and does not judge the polarity of reset nets.
- `top_rst_handshake` shows that the read selected at the assertion of `rst_n` is issued and
  drained. Simulation cannot show the setup window hazard that the change removes.
- Reads outstanding, or an address presented, when `por_n` is asserted are forgotten. `por_n`
  must be asserted only with no read outstanding and ARVALID low, or with a reset of the memory
  path, or late beats corrupt the first program.
- After a destination reset of the handshake crossing, recovery takes four more mark round
  trips, and the specification gives no latency for the unlock status after `trst_n`.
- With `tck` stopped after `por_n`, the TAP and the engine's view of it stay in reset until
  `tck` runs.
- The IDCODE manufacturer field is zero and must be set by the integrator.
- A request that fails with a link error may still have been applied at its endpoint, when the
  STATUS of its last attempt was lost. The scheduler then ends the session through the abort path.
- One STATUS carries the most severe response code of all writes applied since the previous
  STATUS, so a write's own code is exact only when it was the only write in that interval.
- The scheduler has no reseed stall counter register. Stalls are measured by the testbench from
  the clock enables.
- Sessions with two patterns shorter than the credit loop (for example L = 8, D = 1) stall at the
  third pattern (`top_short_preload`). No target is set for such sessions.
- Group delivery is proved with a stand-in for the host's group sender, not the host, by
  bounded runs for one-word GWRITEs to two members (depth 34 with corruption, 46 on a clean
  ring), and a resend by timeout lies beyond the depth with corruption.
- Ring delivery is proved only by bounded runs for one-word WRITEs (depth 37 with corruption, 60
  on a clean ring), and completion within a bound after corruption stops is not proved. The
  checkers hold no concurrent form of the proofs' link between a request and its write, nor of
  the completion bound.
- The proof that the endpoint buffers are never pushed while full has no concurrent form in the
  buffer checker, which checks only that such a push changes nothing.
- The budget rule is proved in its form at admission, and its standing form was not decided.
- The compactor proof uses an all-zero good response, so linearity in the sample rests on the
  compactor's structure and on the simulation checker.
- The request length proofs leave out a request cut by the controller reset in the unlock unit.
  The window proof assumes that the builder allocates only into a window with room, and the
  payload count on the ring is checked against the header in simulation only.
- The crossing's progress proof (`cdc_hs_progress`) is bounded to depth 68 at a clock ratio of
  at most one edge, so it covers only the opening after the start-up reset. A wedge after later
  resets is checked in simulation only.
- `a_take_once` of the crossing checker reads a counter across the clock domains, so it holds
  in simulation only.
- The address order proof of the March engine is bounded at depth 40 and small: one memory, one
  background, up to 4 words and up to 3 elements of up to 2 operations.
- The repair update proof uses an 8-bit chain only.
- The saturation proof covers the fail log unit alone, with an 8-bit count in place of the
  product's 24 bits.
- The failing read count is not visible in the registers at the top level (only over the ring),
  so its saturation is shown by the unit test and the proof alone.
- March SS does not run on the 65,536-word memory, which runs March C- only.
- The collar SRAM model keeps its content through a power-down.
- The CRC error on the image WRITE is placed by the host's timing, and the test fails loudly if
  the error hits another request. The power drops across the repair update are placed by the
  image's shift count.
- In cases with more than one session per domain, fail log entries are assigned to sessions by
  when each report arrives.
- The collar models take the session kind, which decides whether the memory bus and chain may
  move, from the START seen on the host link.
- `tb_sched` runs the scheduler against an idealized ring and endpoint. The scheduler checker
  derives the repair pending and raise conditions itself for its MEMORY admission bound.
- `top_budget_race` times its write from internal scheduler signals, so it fails loudly if the
  admission timing changes.
- `ring_queue_full_1` and `_2` count the runs of each READ at the register port, not
  which of its copies ran. The runs must be at least the copies that found room and at most the
  copies less those that found the queue full. A copy that arrives while a slot is leaving or
  within 8 cycles of another copy counts toward neither bound. These were 157 of 486 and 153 of
  665 copies in the two tests.
- `top_unlock_pulse` places its pulses by the specification's timing, with about ten cycles of
  margin, and cannot see a counted success because `rst_n` relocks access.
- The port list of the device harness is kept in step with `jlb_top` by hand. A missing port
  fails the build, and `tb_gl_reset` leaves an input without a listed idle value at X.
- The twin device of the secrecy bench shares every input of the first device, the memory and
  repair inputs included, and the models answer the first device only.
- The digest of the shared test inputs covers only `dv/model`, `dv/plant` and the `gen*`
  files of each area.
- The Murphi models are small: the destination models leave out more than one destination and a
  corrupted destination field, which the ring testbench covers, and the group model has two
  members, a group window of 2, at most 2 group requests, one packet per link and one move of
  the shared space. The group pipeline model has the same members and group window beside one
  destination window of 1, replay buffers of 2 words, at most two faults and one power loss per
  run, and no other group moving the shared space. The counterexamples of G-1 and G-2 were found
  in the group space only, and the destination halves of their fixes rest on the same argument.
  With one fault beside a WRITE, the group pipeline model checks progress only with group
  requests that name both members (`snet_host_group_fault_both`). With free masks the run took
  302 s with the progress check, past the five-minute limit, so that variant checks safety only.
- Every write failed with `link_error` completes alike on the group channel, so
  `ring_host_group_unsent_1` sees the order of an unsent write only against the READs placed
  around it. In its attempt limit run only the first READ is taken while the window is still
  failing, and the unsent writes are taken after it.
- G-2 is shown on the ring of RTL nodes and endpoint links by `ring_g2_*`, whose link stage
  holds the old STATUS or GSYNC for up to 361 cycles of a 400-cycle response timeout, and against
  behavioral nodes by `ring_host_group_g2_1`. The ring of `jlb_top` has no such stage, so the top
  level shows only the power loss that starts the case (`top_group_error_power_loss`).
- Simulation shows no metastability, so the extra synchronizer flops of the clock crossing
  handshake and the freeze of the surviving isolation and lockout state are argued, not shown by
  a failing test.
- Mutants M17, M24, M52 and M66 are proved equivalent by the equivalence checker, not killed by a
  test. M67 is waived, because no test can tell it from the design and a proof would need the
  whole session context around the drain.
- The plant's fault sample leaves out faults that change a shift cycle, because the kyupy model
  covers the capture cycles only.
- The lowest member's domain is not admitted again until the group context is idle, because its
  queues serve the group, even when that member has left the group early.
- The members' first shift cycles can lie further apart than the three cycles of the plan
  when a node between them inserts a response as GO passes, because GO then waits in that
  node's insertion FIFO. The specification's bound adds these waits, and
  `top_group_error_status_lost` shows 8 cycles, of which GO waited 5 at nodes 1 and 2.
- The start skew bound is checked in every top-level group test, for a GO sent once. A GO sent
  again is only reported, and MEMORY group sessions have no shift cycle to check.
- Short LOS patterns with windows of one pattern (`L` of 1 or 2 at `D` of 1 and `S` of 0)
  wait at some window boundaries by the snapshot rule even with every golden entry present, as
  the specification gives.
- The shift exposure filter of the transition fault sample is a simulation on 512 random plant
  states, so a net that disturbs a shift only in rarer states can remain in the sample.
- The netlist of the gate-level runs is synthesized with the default `ScanEnOneCycle`, so the
  testbenches built with another value (`top_los_skips`, `cluster_scan_en_slow`) cannot run
  at gate level.
- The LOS sequence proof is bounded at depth 30 and small: `L` up to 3, `D` up to 2 and up
  to three patterns.
- `top_los_stall_s0` measures a host link load of 84.8%, 0.2 points under the 85% limit that
  it checks, so another simulator seed or memory latency can make it fail.
- `top_chain_log_full` reads the scheduler's internal fail log push to find the arrival cycle
  at the register block, so it cannot run at gate level.
- A session error that arrives in the cycle of a flagged push can still let that push through,
  because the error reaches the drain one cycle later through the abort state (a program abort
  stops it in the same cycle).
- The chain pairing proof is bounded at depth 32 and small, with two chains carrying data and the
  endpoint's behaviour assumed. It took 153 s of the 900 s limit of each proof in the final CI
  run, and 678 to 796 s in earlier runs in which the simulation targets, or a layout or gate-level
  run beside them, shared its cores at the same priority.
- That `jlb_cmp` with chain capture off equals its release 1.3 form is not proved unbounded,
  because that proof was undecided after 20 minutes. A bounded check to depth 20 passed, and
  `jlb_seq` was proved equal unbounded.
- No test sees a chain table request withdrawn in favour of a seed or golden request.
- The drain's active condition on the chain register data (`rdata_take` in `jlb_sched_drain`) is
  redundant, because data that arrives late cannot reach a push.
