# Japonica-LBIST

Japonica-LBIST is an in-field logic BIST subsystem for automotive microcontrollers. It tests four
scan domains of 512 chains each, with chains of up to 256 flops, while the rest of the chip keeps
running. A scheduler fetches a test program over AXI4 and streams configuration, PRPG seeds and
golden signatures over a 32-bit packet ring to one endpoint per domain. Each endpoint isolates its
domain, shifts pseudo-random patterns in through clock enables, compacts and compresses the
responses, compares signatures per window and returns the domain to function through reset.
External scan-network access is locked behind a PRESENT-80 challenge-response unlock over JTAG.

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
  never cross 4 KB, up to 16 bursts outstanding), with per-domain seed and golden queues.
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
- APB4 registers with byte parity, interrupts and fault collector alarms; C register header in
  `sw/jlb_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with `.f` file lists; `rtl/top/top.f` is the whole block; `rtl/chk/` holds the bound checkers |
| `dv/` | Testbenches (`dv/tb/<area>`), the NumPy reference model (`dv/model`), the plant (`dv/plant`), the mutant table |
| `doc/` | Interface specification, verification plan and results, synthesis results, design review |
| `sw/` | C register header |
| `syn/` | Timing constraints |
| `model/` | Murphi models of the ring replay protocol |
| `scripts/` | Test runner, lint, mutants and the constant-table generator |
| `tools/` | Everything specific to the team's EDA tools (see `tools/README.rst`) |

## Use

The CI entry is `bash .ci/run`. It creates a Python environment with the packages of
`dv/requirements.txt` (NumPy, kyupy and numba) and runs `make lint`, `make test`, `make elab`,
`make mutants`, `make formal` and `make coverage`, ending with a line `N passed, N failed`. Tests listed in
`dv/known_failing.txt` run and are reported but not counted. Tool-specific commands and options
are kept in `tools/`, whose `README.rst` says which tool runs each step.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | Every test of the `tests.txt` files named in the Makefile, on fixed seeds, with the bound checkers on |
| `make elab` | Design read by synthesis, refusing latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | The 30 drawn RTL mutants of `dv/mutants.tsv`, each on a copy against its test, or its equivalence proof or waiver |
| `make formal` | SymbiYosys proofs of the FIFO, ring node and isolation handshakes |
| `make coverage` | Line and branch coverage in Verilator over the unit, cluster, ring and top tests, at least 90% per unit |
| `make synth` | Synthesis of the block and its units at the slow corner (outside CI) |
| `make model` | Murphi check of the ring replay protocol (outside CI, needs the Debian package `rumur`) |

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Pattern time, every L, D, S of the test plan | exactly `L*D + 2 + 2*S` | at most `L*D + 6` | `make test` (`cluster_timing_*`) |
| Reseed stalls, four domains, L = 32, D = 1, R = 1, memory latency 100 | 0 | 0 | `make test` (`top_reseed_stall`) |
| Verdict agreement with kyupy fault simulation, 300 sampled stuck-at faults | 300 of 300 | at least 99% | `make test` (`top_faults300`) |
| Host link load with back-to-back 3-word WRITEs | 1.00 words per cycle | 20 per 38 cycles needed | `make test` (`ring_throughput_1`) |
| Host link load, four domains reseeding every pattern, L = 32, D = 1, windows of 1, settle 0 and 2 | 82.4% and 73.4% | below 85% and 75% | `make test` (`top_link_s0_w1`, `top_link_s2_w1`) |
| RTL line and branch coverage, all units | 97.7% of lines, 97.2% of branches, every unit at least 93.8% | 90% per unit | `make coverage` |
| Worst setup slack of `jlb_top`, slow corner, 450 MHz `clk` | +74 ps with estimated wires, +79 ps with ideal clocks | no negative slack | `make synth` |
| Worst setup slack of `jlb_top`, 50 MHz `tck` | +3,902 ps | no negative slack | `make synth` |
| Cells and flops of `jlb_top` | 190,944 cells, 47,126 flops | none | `make synth` |

## Known issues

Each line is a feature not built, a missed target, a failing test that stays in the suite or a
weakness found by a probe or by reasoning. The verification document keeps the same list.

- Place and route, the equivalence check of routed netlists and the gate-level test are not built,
  and the Makefile has no target for them. Timing figures come from synthesis estimates only.
- Three cover points of the checkers are never hit in `make coverage`: all four endpoint transmit
  slots in use (`c_slots_full`), a push to a full endpoint buffer (`c_push_full`), and a push and
  pop of the fail FIFO in one cycle (`c_push_and_pop`).
- The sequencer checker is left out of the coverage builds, so its assertions run only in `make
  test`.
- Units synthesized alone, with 30% of the period taken as port delay, show negative slack with
  ideal clocks in `make synth`: `jlb_dp` -161 ps (start pulse to the window position counter),
  `jlb_sched` -37 ps and `jlb_snet_host` -14 ps. Inside `jlb_top` these paths meet timing.
- `jlb_top` has about 47,000 flops in `make synth` against the roughly 30,000 that the architecture
  expects. The scheduler alone holds about 11,000.
- A request that fails with a link error may still have been applied at its endpoint, when the
  STATUS of its last attempt was lost. The scheduler then ends the session through the abort path.
- One STATUS carries the most severe response code of all writes applied since the previous STATUS,
  so a write's own code is exact only when it was the only write in that interval.
- The ring host's idle flag to the scheduler does not include requests still waiting at the
  channels, and a power loss fails the outstanding requests without a pulse to the link error
  counter.
- After `rst_n` the scheduler issues its first read only after 1,024 idle cycles of the read data
  channel. A memory that pauses longer than that inside a burst of a read accepted before the reset
  would break the rule.
- The scheduler has no reseed stall counter register. Stalls are measured by the testbench from the
  clock enables.
- Sessions with two patterns shorter than the credit loop (for example L = 8, D = 1) stall at the
  third pattern (`top_short_preload`). No target is set for such sessions.
- The formal proofs do not cover the endpoint's sequence rule or the scheduler's budget rule. Both
  are checked by concurrent assertions in simulation only.
- The Murphi models leave out power loss, more than one destination and a corrupted destination
  field, which the ring testbench covers in simulation.
- Simulation shows no metastability, so the extra synchronizer flops of the clock crossing handshake
  and the freeze of the surviving isolation and lockout state are argued, not shown by a failing
  test.
- Mutant M08 is waived because no port can observe it (argued, not proved). M17 and M24 are proved
  equivalent.
- The plant's fault sample leaves out faults that change a shift cycle, because the kyupy model
  covers the capture cycles only.
- The timing constraints declare `clk` and `tck` asynchronous, so the bundled-data path of the clock
  crossing handshake has no bounded maximum delay yet.
- The IDCODE manufacturer field is zero and must be set by the integrator.
- `por_n` does not reach the TAP, which only `trst_n` resets, so the TAP keeps its state and
  `jtag_tdo_en` its value while `por_n` is low, against the reset values of the interface
  specification (Resets). `top_reset_por` fails on it.
- `top_reset_drain` fails on the read manager that waits for 1,024 idle cycles after `rst_n` instead
  of counting the beats owed. The counting read manager of the interface specification (Data Left
  Over) has not been run against this test.
- Reads outstanding when `por_n` is asserted are forgotten. The memory path must be reset with
  `por_n`, or late beats corrupt the first program.
- When `rst_n` is asserted asynchronously, ARVALID and RREADY fall between clock edges. A fall
  within the setup time of the next edge can be seen differently by the memory and the beat count.
  The count is not frozen ahead of the reset as the isolation state is (argued, no test).
- A relock of external access while no program runs aborts a session left by the tester, but no test
  drives that case. An early session end with seed bursts still in flight is handled by the
  per-domain burst count, which no directed test drives either.
