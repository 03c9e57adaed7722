===========================
Japonica-LBIST Verification
===========================

.. sectnum::
   :depth: 3

Japonica-LBIST is verified against one transaction-level reference model in Python and NumPy
and against independent implementations inside the testbenches (the ring reference and the
register map of the register testbench). No testbench contains a cipher, and every unlock
response comes from the PRESENT-80 part of the model. The model and the tests
are written from the interface specification, and no expected value is taken from the RTL.
Plant responses come from kyupy logic simulation of a synthesized plant netlist, with or without
a stuck-at or transition fault. Bound checker
modules in ``rtl/chk`` hold the concurrent assertions and cover points. The top-level testbench
binds every checker, and each unit testbench binds those of its own unit.

Flow
====

Make Targets
------------

The CI entry ``.ci/run`` runs every target below except ``make model`` and ``make pnr``, and
ends with a line ``N passed, N failed``. Every figure in this document names the target that
measured it.

.. list-table:: Verification targets
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Content
   * - ``make lint``
     - Verilator ``-Wall`` and slang on every shipped file list, each waiver with a reason.
   * - ``make test``
     - Every test of the ``tests.txt`` files named in the Makefile, on fixed seeds, with the
       bound checkers on (`Test Runner`_).
   * - ``make elab``
     - The whole design read by synthesis, refusing latches, combinational loops, undriven and
       multiply driven nets.
   * - ``make formal``
     - SymbiYosys proofs of the FIFO, ring node, ring delivery, group delivery, endpoint
       buffers, isolation handshakes, power-budget admission, compactor, MISR, handshake
       crossing, unlock engine and request lengths, of the March engine, repair chain
       controller and fail count, of the LOS sequence, and of the chain buffer pairing of the
       sequencer and compare unit (`Formal Proofs`_).
   * - ``make coverage``
     - Line and branch coverage in Verilator over the test lists, and the hits of every cover
       point of the checkers and testbenches (`RTL Coverage`_).
   * - ``make mutants``
     - The drawn RTL mutants of ``dv/mutants.tsv``, 67 rows (`Mutation Tests`_).
   * - ``make model``
     - Murphi checks of the ring replay protocol and of the group stream, outside CI
       (`Protocol Model Check`_).
   * - ``make resets``
     - Synthesis of ``jlb_top`` and the query of its reset structure, outside CI. The synthesis
       document (Reset Structure) describes it and its results.
   * - ``make pnr``
     - Synthesis, layout of the whole ``jlb_top`` at the slow and fast corners, the sign-off
       report check, the equivalence proof of the routed netlist and the gate-level runs, outside
       CI. The synthesis document (Layout Results) describes it and its results.

Test Runner
-----------

``make test`` calls ``scripts/run_tests.py`` with the lists ``dv/tests.txt``,
``dv/tb/<area>/tests.txt`` for the areas ``common_tb``, ``iso``, ``ring``, ``auth``,
``cluster``, ``mbist``, ``top``, ``memmodel``, ``sched_extra`` and ``cov_extra``, and ``dv/tests_random_init.txt`` (`Random Initial
State`_). A list line is ``<name> <file list> <top> <seed>
[plusargs]``, or ``<name> cmd <command>`` for a check that is not a simulation
(``tables_check`` runs ``scripts/gen_tables.py --check``, ``cluster_model_checks`` runs the
model checks). The cases of an area are generated once by its ``gen.sh``. The generation runs in
the background while the tests of the other areas run, and a test of that area waits for it.
The cases go to a folder of the build that ``make mutants`` and ``make coverage`` share
(``CASES`` in the Makefile). Beside them is a digest of the generator's inputs (the models in
``dv/model``, the plant in ``dv/plant`` and the area's own ``gen*`` files), and a target that
finds the digest unchanged reuses the cases instead of generating them again. A lock keeps two
targets from generating the same area at once.
A simulation passes when it exits with status 0, prints ``TEST PASSED`` and prints no line that
starts with ``TEST FAILED``. A test named in ``dv/known_failing.txt`` runs and is reported but
not counted. The list is empty.

Release Runs
------------

The results below come from the release runs of release 1.4.1, which holds the features of release
1.4. The results of ``make lint``, ``make test``, ``make elab``, ``make formal``, ``make mutants``
and ``make coverage`` come from the final run of ``bash .ci/run``, on a clean clone of the final
code revision, whose later changes are to documents only, with an empty ``HOME``, on eight cores
with nothing else running, the targets side by side. Every target passed. ``make model`` did not run
on releases 1.3 to 1.4.1, because the ring protocol and its models did not change, and its row is
that of release 1.2.

The figures of the chapters before `Failing-Chain Capture`_ were measured on release 1.3, on the
release candidate of that release, and those of `Failing-Chain Capture`_ on release 1.4. The
final run of ``make test`` on release 1.4.1 repeats their tests, and the figures that the
README's results table takes from them are equal in all three releases. The result of each
target is listed below. The chapters that follow give the figures of each area, each with the
test or target that measures it.

.. list-table:: Results of the release runs
   :header-rows: 1
   :widths: 20 56 24

   * - Target
     - Result
     - Run time
   * - ``make lint``
     - 20 of 20 lint runs pass
     - 53 s
   * - ``make test``
     - 528 of 528 tests pass, none listed as known failing
     - 429 s
   * - ``make elab``
     - No latch, combinational loop, undriven or multiply driven net
     - 0 s
   * - ``make formal``
     - 30 of 30 proofs pass (`Proof Results`_)
     - 193 s
   * - ``make mutants``
     - 67 of 67 rows pass: 62 killed, 4 proved equivalent, 1 waived (`Mutant Results`_)
     - 234 s, after the tests
   * - ``make coverage``
     - 501 of 501 runs pass, 282 of 282 cover points hit, every unit at least 93.2% of lines
       and branches, 98.4% of lines and 98.3% of branches in all (`Coverage Results`_)
     - 867 s
   * - ``bash .ci/run``
     - Every target above passes, 654 passed and 0 failed
     - 867 s
   * - ``make model``
     - 14 of 14 model checks of release 1.2 without error (`Models`_)
     - 19 min 33 s, on two threads

Reference Model
===============

Model Interface
---------------

The datapath model ``dv/model/jlb_model.py`` reads the generated constant tables
(``dv/model/jlb_tables.json``) and computes, for a session configuration, seed list, static mask
and plant responses, every scan-in bit, the mask PRPG and expander bits, the compactor output of
every unload pulse, the MISR and the window snapshots. The fail log is derived from the snapshots
and the golden signatures with the overflow rule, so the log always holds the first failing
windows. The model works on all 512 chains at once and keeps the 64-bit registers as integers.
The functions used by the testbenches are listed below.

.. list-table:: Model interface
   :header-rows: 1
   :widths: 38 62

   * - Function
     - Result
   * - ``load_tables()``
     - Ring generator feedback, phase shifter taps, compactor columns and mask expander taps
   * - ``SessionCfg(patterns, chain_len, divider, settle, window, reseed, window_reset,
       launch_shift)``
     - Session configuration (``P``, ``L``, ``D``, ``S``, ``W``, ``R``, window mode, launch
       mode)
   * - ``scan_in_bits(t, cfg, seeds)``
     - Scan-in bit of every chain at every shift pulse, shape ``(P+1, L, 512)``
   * - ``loaded_state(bits, L)``
     - Flop values after one shift phase, shape ``(512, L)``
   * - ``run_session(t, cfg, seeds, mask, responses)``
     - Window snapshots in order, one per window
   * - ``fail_log(snapshots, goldens, depth, cfg)``
     - Logged entries (window, last pattern, signature), overflow flag and failing window count
   * - ``crc16(words, trailer_hi)``
     - Ring CRC-16 over the header, payload and the upper half of the trailer
   * - ``pattern_cycles(cfg)``
     - Pattern time, ``L*D + 2 + 2*S`` in LOC and ``(L-1)*D + 2 + S`` in LOS
   * - ``launch_delayed(cfg)``
     - True for LOC with ``D + S`` of 1, where the launch edge follows the last shift edge by
       one cycle

The plant part of the top-level generator (``dv/model/top_gen.py``) gives the responses. The
gate-level plant (``GatePlant``) simulates the synthesized netlist in kyupy, and the chain model
(``ChainPlant``) the behavioral plant of chains longer than 8. ``capture(states, fault,
launch_shift)`` gives one functional capture per pattern in LOS and two in LOC.
``transition_capture(states, tfault, cfg, init)`` simulates the patterns of one transition
fault in order on the faulty machine, in the frames ``V0``, ``V1`` and ``V2`` of the interface
specification (Transition Faults), with kyupy and a stuck mask per time slot. ``init`` is the
plant state before the session. The transition sites are the stuck-at sites that pass the
fan-out rule of the specification's fault sample, and the sample also leaves out the nets that
the shift exposure filter finds on 512 random states. At L = 8 the generation step of
``make test`` reported 16,245 stuck-at sites and 14,068 transition sites. It does not report
how many sites the shift exposure filter drops.

Model Checks
------------

``dv/model/test_model.py`` checks the model on its own and prints ``MODEL CHECKS PASSED``. It
runs in ``make test`` as ``cluster_model_checks``. The gate table check runs there as
``top_gate_table_check``, once the top-level cases are generated, on the plant netlist in the
generated cases folder, and it fails when that netlist is missing. Every datapath check runs on a small
stand-in table set and again on the generated tables. The transition checks run on a small
hand-written plant with chains of three flops, whose gates the test evaluates cycle by
cycle on its own, apart from kyupy and the plant classes. The checks are listed below.

.. list-table:: Model checks
   :header-rows: 1
   :widths: 24 44 32

   * - Check
     - Property
     - Stimulus
   * - Table shape
     - Three distinct entries per chain, every compactor output used 24 times, distinct columns
       and expander triples
     - Whole tables
   * - Compactor single and double
     - Every single- and double-chain error in one shift changes the compactor output
     - All 512 single and 130,816 double errors
   * - Compactor columns
     - Output bit ``j`` is the XOR of the chains whose column holds ``j``
     - 16 random vectors against a per-chain loop
   * - MISR linearity
     - Signature of good XOR error equals good signature XOR error signature
     - 20 random streams of up to 600 words, and a whole session with sparse errors
   * - MISR polynomial
     - Transition matrix has order ``2^64 - 1``, so ``x^64 + x^4 + x^3 + x + 1`` is primitive
     - Matrix powers over GF(2)
   * - PRPG period
     - No state repeats within 4,000 steps, never zero from non-zero, transition matrix of order
       ``2^64 - 1``
     - Four random seeds
   * - PRPG ring form
     - Next state is the rotation plus the listed feedback
     - 50 random states
   * - Mask PRPG
     - Order ``2^32 - 1``, zero stays zero, known steps
     - Fixed states
   * - Phase shifter
     - Chain ``c`` is the XOR of its three listed stages
     - 8 random states, all chains
   * - Scan-in timing
     - Reseed points, PRPG running on across patterns and into phase ``P``, load order
     - ``P = 5``, ``R = 2``
   * - Session reference
     - Pulse-by-pulse session loop agrees with the vectorized model
     - Four configurations with static and dynamic masks
   * - Last window
     - Short last window, and a boundary on the last pattern
     - ``P = 7`` and ``P = 6`` with ``W = 3``
   * - Long window
     - ``W > P`` and ``R > P`` give one window and one seed
     - ``P = 3``, ``W = 100``, ``R = 200``
   * - Single pattern
     - ``P = 1`` has two shift phases and one window
     - ``L = 6``
   * - Window modes
     - Reset mode restarts from zero, cumulative runs on, first windows equal
     - ``P = 6``, ``W = 2``
   * - Masking
     - A static or dynamic mask hides exactly its chain and pulse
     - Single-bit errors
   * - Fail log
     - First failing windows logged, overflow only past eight
     - Synthetic snapshot lists
   * - CRC-16
     - ``"123456789"`` gives ``0x29B1``, and word-wise CRC equals a byte-wise routine
     - 50 random packets
   * - Pattern time
     - ``L*D + 2 + 2*S`` in LOC, ``(L-1)*D + 2 + S`` in LOS, and never above ``L*D + 6``
     - Every ``L``, ``D``, ``S`` of the test plan in both modes
   * - Descriptor launch bit
     - Bit 46 of descriptor word 0 carries the launch mode and changes no other bit
     - Both modes
   * - Chain parity reference
     - Per-window chain parities equal a bit-by-bit loop over the observed unload bits, masked
       chains read 0, and the XOR of all parities of a window equals the XOR of every
       compactor output bit of its shifts
     - Five configurations, LOC and LOS, windows of 1 to 9 patterns, static and dynamic masks
   * - Chain parity linearity
     - The vector of good XOR error responses equals the parity of the error stream
     - Sparse random errors, ``W = 2``
   * - Even chain errors
     - A chain with two errors in a window is not flagged but changes the signature, one with
       one or three errors is flagged in its own window
     - Single errors placed by hand
   * - Masked chains
     - Errors on statically masked chains and on dynamically masked bits flag no chain and
       leave the signature unchanged
     - Two static chains, 40 masked bits
   * - Parity restart
     - In cumulative mode a window's parities do not depend on the windows before it, and both
       window modes give the same parities
     - One error in window 0 of ``P = 4``, ``W = 2``
   * - Chain table layout
     - Bit ``c`` of an entry is byte ``c/8`` bit ``c mod 8``, beat ``c/64`` bit ``c mod 64``
     - Six single chains
   * - Descriptor chain fields
     - A session with a chain table sets bit 47 of word 0, changes no other bit, and puts the
       64-byte aligned table address in beat 5, whose entries hold the parities
     - One table of three windows, and a session without one
   * - Transition model
     - ``transition_capture`` equals the cycle-by-cycle evaluation of the small plant, and the
       fault-free captures equal it too
     - 18 faults (both directions on 9 functional nets) in 7 mode, ``D`` and ``S`` settings,
       6 patterns each
   * - Launch from the scan-out bit
     - The launch value of pattern 0 depends on ``V1[L-1]``, taken from the plant state before
       the session
     - A net that reads the scan-out flops, in LOS and in LOC with ``D + S`` of 1
   * - Previous pattern
     - The faulty capture of pattern ``p`` changes ``V1`` of pattern ``p+1``, and the model
       follows the faulty machine
     - Every functional net, 8 patterns, in LOS and in LOC with ``D + S`` of 1
   * - Transition sampling
     - Only functional nets are sampled, the fan-out of the inputs is excluded, the shift
       exposed net is found, and a sample has half of each direction
     - Small plant
   * - Shift exposure
     - Delaying the shift exposed net corrupts a shift, so it must never be sampled
     - Both directions in LOS
   * - Transition chain vectors
     - Failing-chain vectors of the in-order faulty captures equal the bit-by-bit parities of
       the cycle-by-cycle evaluation
     - 18 faults in LOS and in LOC with ``D + S`` of 1 and 3, ``W = 2``
   * - Gate table
     - ``transition_capture`` equals an evaluation of the synthesized plant's gate table
     - 24 sampled faults in 4 settings, with ``--netlist``

PRESENT-80 Reference
--------------------

The unlock responses come from ``dv/model/jlb_present.py``, written
from "PRESENT: An Ultra-Lightweight Block Cipher", Section 3 (S-box layer, permutation layer and
the 80-bit key schedule, 31 rounds and a final key addition). The generators write tables of
keys, TRNG words and ciphertexts (``dv/tb/auth/gen.sh`` for the unlock unit testbench,
``dv/tb/top/gen.sh`` for the top level), and the testbenches look every response up by
challenge. ``dv/model/test_present.py`` checks the model on its own and runs in ``make test`` as
``auth_present_model``. Its checks are listed below.

.. list-table:: PRESENT-80 model checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - S-box, conditions 1 and 2 (Section 4.3)
     - Every entry of the difference table for nonzero input and output differences is at most
       4, and 0 where both differences have weight 1. The largest entry is 4 (probability 2^-2,
       Section 5).
   * - S-box, conditions 3 and 4 (Section 4.3)
     - Every Walsh coefficient for nonzero masks is at most 8 in magnitude (largest bias 1/4),
       and at most 4 where both masks have weight 1. The S-box is a bijection.
   * - Permutation
     - P(i) = 16i mod 63 for i below 63, bit 63 fixed, a permutation of 64 bits, and
       ``p_layer`` moves every single bit to P(i).
   * - Key schedule
     - The key update against a bit-list transcription of the three update steps for 200
       random keys and rounds, 32 round keys, K2 of the zero key is ``C000000000000000``.
   * - Published test vectors
     - Keys 0 and all ones with plaintexts 0 and all ones give ``5579C1387B228445``,
       ``E72C46C0F5945049``, ``A112FFC72F68417B`` and ``3333DCD3213210D2``.

The cited documents list no fixed-point rule for the S-box, so none is checked. Condition 4 is
checked as at most 4, because for single-bit masks the coefficients are 0 or 4 in magnitude.

Unit Testbenches
================

Common Blocks
-------------

Each common block has a bound checker in ``rtl/chk`` (listed in ``rtl/chk/common_chk.f``) and a
unit testbench in ``dv/tb/common_tb``. The checkers are listed below.

.. list-table:: Common block checkers
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Properties
   * - ``jlb_sync2_chk``
     - Reset value in reset, output equal to the input two edges earlier
   * - ``jlb_rst_sync_chk``
     - Output low while the input is low, release exactly at the second edge after the input
   * - ``jlb_rst_sample_chk``
     - Output low at every edge that sees the asynchronous reset low, otherwise equal to the
       reset request two edges earlier, in both directions. A copy whose output followed the
       request one edge early failed ``top_rst_mid`` through this checker.
   * - ``jlb_cdc_hs_chk``
     - Reset values, ``src_ready`` only in an open session, a new request only after the last
       acknowledge, held data stable, ``dst_valid`` and ``dst_data`` held until taken, capture
       only into an empty register, acknowledge toggles only on a take and then matches the
       request. After a destination reset the destination waits for its settle marks and
       captures nothing until it has seen the source close, a word in flight when the source
       sees a destination reset ends with ``src_drop_p``, every word taken was offered after
       the previous take, and the source is never closed for 96 edges of each clock with both
       sides out of reset. Properties that look one edge back stay off for one edge after a
       reset, because a pulse with no clock edge inside leaves their past values from before
       it.
   * - ``jlb_fifo_chk``
     - Empty in reset, no push taken when full, no pop when empty, count within range and equal
       to a shadow queue, pop data in push order

The tests are listed below. All of them run in ``make test`` and in the Verilator builds of
``make coverage``.

.. list-table:: Common block tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``common_fifo``, ``common_fifo_s2``
     - ``tb_fifo`` at depth 5 on two seeds. Random push and pop in phases that fill, drain and
       run at full rate, reset in mid-traffic, a push in the first cycle after each reset. Every
       output is compared with a queue reference.
   * - ``common_cdc_fast_to_slow``, ``common_cdc_slow_to_fast``, ``common_cdc_near_equal``
     - ``tb_cdc_hs`` with 3,000 numbered transfers with random valid and ready, at 450 MHz to
       50 MHz, 50 MHz to 450 MHz and two nearly equal clocks (2,222 ps and 2,310 ps). Twelve
       resets of each side alone, mostly while a transfer is in flight, each followed by an
       offer in the first source cycle after the reset. Then 32 resets of each side, shorter
       than two periods of the other clock, at delays swept from a fire until the source has
       seen its acknowledge. Every word arrives at most once and in order, a completed transfer
       was delivered, every undelivered one ends with ``src_drop_p`` or a source reset, the
       offer after each swept reset is taken within 80 periods of the slower clock, and the
       sweep hits transfers both before and after their delivery.
   * - ``common_rst_sync``
     - ``tb_rst_sync`` with 400 reset pulses asserted anywhere in the cycle, a quarter shorter
       than a clock period. Assertion within 1 ps, release at the second edge, and ``jlb_sync2``
       (reset value ``4'hA``) at its reset value 1 ps after each assertion and following its
       input two edges later. A two-state start can leave the synchronizer output low before
       the first assertion, so that ``jlb_sync2`` sees no reset edge. The first check therefore
       waits for the first clock when it fails at 1 ps.

A simulation without metastability cannot exercise the extra synchronizer flops of the clock
crossing or its zero-toggle condition for opening a session, and removing them leaves these
tests passing.

Isolation Controller
--------------------

The bound checker ``jlb_iso_chk`` asserts the four-phase rules, that ``dom_rst_req`` rises only
while isolation is acknowledged and is only high while ``dom_iso_req`` is high, that
``dom_iso_req`` falls only after a completed reset, that the surviving state is frozen one cycle
before the state machine is cleared and holds while it is cleared (``a_frozen_in_reset``), that
the clock is forced during reset, and the power-on reset values.

The testbench ``dv/tb/iso/tb_iso.sv`` contains a domain responder with programmable delays per
acknowledge edge. It checks the handshakes from the domain side, independently of the design
state. Each scenario runs as ``iso_<scenario>`` in ``make test``, and the scenarios are listed
below.

.. list-table:: Isolation tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - ``iso_prompt``
     - 40 sessions with acknowledges after 1 to 6 cycles. Every session resets and releases the
       domain with no error.
   * - ``iso_late_iso_ack``
     - Timeout 2, isolation acknowledge after 150 cycles. The error appears 32 to 48 cycles
       after the request, ``dom_iso_req`` stays high and no reset is requested before the
       acknowledge. The next isolation, acknowledged after 60 cycles, is not reported earlier.
   * - ``iso_rst_ack_stuck``
     - ``dom_rst_ack`` never rises. The error appears 48 to 64 cycles after ``dom_rst_req``
       rose. For 2,000 cycles the domain stays isolated with ``dom_rst_req`` low. A later
       ``rst_n`` pulse runs one reset and releases the domain.
   * - ``iso_rst_ack_high``
     - ``dom_rst_ack`` rises after the isolation acknowledge and never falls. With timeout 3
       the error appears 48 to 72 cycles after the restore request (16T + 1 = 49 cycles plus
       register and synchronizer delays), and no reset is requested for 2,000 cycles. After the
       domain lets go, an ``rst_n`` pulse runs exactly one reset and releases the domain with no
       error.
   * - ``iso_rst_ack_no_fall``
     - Timeout 3, ``dom_rst_ack`` stays high after ``dom_rst_req`` falls. The error and
       ``iso_ep_restored`` appear 48 to 64 cycles after ``dom_rst_req`` fell. For 2,000 cycles
       the domain stays isolated with no new reset request. After the domain lets go, an
       ``rst_n`` pulse runs exactly one reset and releases the domain.
   * - ``iso_late_release``
     - Timeout 2, ``dom_iso_ack`` falls 150 cycles after ``dom_iso_req``. The error appears 32
       to 48 cycles after ``dom_iso_req`` fell, with ``iso_ep_restored`` and with
       ``iso_ep_in_function`` low. The domain returns to function once the acknowledge falls.
       The error holds while the endpoint requests stay high and clears once both are low.
   * - ``iso_boot_release``
     - Timeout 16, ``dom_iso_ack`` falls 120 cycles after ``dom_iso_req``. An ``rst_n`` pulse
       during the release leaves ``dom_iso_req`` low, ``iso_ep_in_function`` stays low until
       the acknowledge falls, and the domain returns to function with no reset request and no
       error.
   * - ``iso_rst_n_pulse``
     - 20 ``rst_n`` pulses while isolated, half of them during the reset handshake.
       ``dom_iso_req`` holds, and the recovery runs exactly one reset and then releases. In the
       Verilator coverage build, seed 4 gives a one-cycle ``rst_n`` pulse, which is the case that
       the freeze of the surviving request until the state machine has restarted covers.
   * - ``iso_pwr_glitch``
     - 20 power-downs of 1 to 30 cycles while isolated. ``dom_iso_req`` stays high until a reset
       has completed after the power returned.
   * - ``iso_first_cycle``
     - An isolation request in the first cycle after ``por_n``, after ``rst_n`` and after
       power-up. Each is served and ends with a completed reset and release.

Unlock Unit
-----------

The testbench ``dv/tb/auth/tb_auth.sv`` drives ``jlb_auth`` through its JTAG pins with a 50 MHz
``tck`` against a 450 MHz ``clk``. The device key is one of 16 keys of the table written by
``dv/tb/auth/gen.sh`` (`PRESENT-80 Reference`_), chosen by the test's seed, and the TRNG model
offers the table's 64 words in turn, each after a random gap. Every ciphertext the tests submit,
including those under a key one bit away from the device key and of the zero challenge, and the
random cases of ``auth_present_vectors``, comes from that table, and a response that is not in
the table fails the test. The testbench also holds an OTP model whose key becomes valid some
cycles after power-on, and a ring host model on the external channel that records every request and answers
from its own register values. In ``auth_ring_access`` 30% of its completions carry a link
error or ``RESP_BUSY``.
The tests are listed below.

.. list-table:: Unlock tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``auth_present_vectors``
     - The four published vectors and 20 random key and plaintext pairs, each compared once
       correct and once with one bit flipped. The result comes exactly 34 cycles after the
       start, matches only the right ciphertext, and the key register is clear afterwards.
   * - ``auth_unlock_1``, ``auth_unlock_2``
     - IDCODE ``0x14A4C001`` after reset, status valid and locked with no failure, then a full
       unlock with the failure count still zero.
   * - ``auth_wrong_response``
     - Two responses with one bit flipped and one computed under a key one bit away. None
       unlocks, the count reaches 3 and lockout is set.
   * - ``auth_lockout``
     - Three failures, then a right response in lockout, which does not unlock. Count and
       lockout survive ``rst_n`` and ``trst_n`` and are cleared only by ``por_n``, after which
       a right response unlocks.
   * - ``auth_stale_challenge``
     - A response with no challenge since reset, a second response to one challenge (after a
       first one that unlocked, with exactly one relock pulse), and a response to a superseded
       challenge. Each counts one failure and none unlocks.
   * - ``auth_ring_locked``
     - A ring request while locked is refused and the channel sees no beat for 200 cycles.
   * - ``auth_ring_access``
     - After an unlock, 16 random READs and WRITEs. Each reaches the channel exactly once with
       the right head, length and data, and the captured result equals the completion.
   * - ``auth_unlock_busy``
     - Unlock while ``sched_auth_busy`` is high, a ring request refused with no traffic and
       access still unlocked, then four requests served once the line falls.
   * - ``auth_ring_busy_edge``
     - 16 requests with ``sched_auth_busy`` rising at swept times around the moment a request
       is taken. Each is either refused with no traffic or reaches the channel once with the
       right data, and both outcomes occur.
   * - ``auth_rst_engine``
     - Six ``rst_n`` pulses at random times while the cipher runs. The key register is clear
       in reset, the interrupted attempt neither unlocks nor counts, and a later unlock works.
   * - ``auth_rst_fail_update``
     - 40 ``rst_n`` pulses swept across the result of a failing attempt. Well before the
       result the attempt counts nothing, well after it the count has grown by one, never
       anything else, and lockout always agrees with the count. Both sides of the sweep occur.
   * - ``auth_trst``
     - ``trst_n`` after an unlock, with TMS low at the first TCK edge. IDCODE on the first
       scan, access relocked with one relock pulse, RING_ACCESS capturing done, refused and
       link_error clear, no ring request pending and no beat on the channel.
   * - ``auth_tlr``
     - Test-Logic-Reset by TMS with the same checks as ``auth_trst``, and a scan taken straight
       out of Test-Logic-Reset.
   * - ``auth_reset_first_access``
     - ``por_n`` and ``rst_n`` released just before the TCK edge that updates a CHALLENGE
       instruction. The request is served and an unlock follows at once.
   * - ``auth_key_scan``
     - Every instruction code scanned past its register. Each selects a register of its stated
       length, BYPASS captures zero, and no 32-bit slice of the key appears in any output.
   * - ``auth_rst_ring``
     - ``rst_n`` with a ring request out. The request completes as a link error or normally,
       never as refused, and access is locked afterwards.
   * - ``auth_por_phases``
     - ``por_n`` alone, with the TAP in Pause-IR, released at 16 phases from 30 ps to almost
       one TCK period before a rising edge, with TMS held low. The TAP is in Test-Logic-Reset
       at the first two edges after the release and in Run-Test/Idle at the third, with
       ``jtag_tdo_en`` low, and IDCODE is read. A second release at the same phase followed by
       five TCK with TMS high also gives IDCODE, the failure count is zero, and an unlock works.

Register Block
--------------

The testbench ``dv/tb/sched_extra/tb_regs.sv`` drives ``jlb_regs`` alone over APB, with the
scheduler and ring host sides driven by the testbench, and checks it against the register map of
the interface specification. The tests are listed below.

.. list-table:: Register block tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``regs_ctrl_write``
     - Writes of CTRL complete without ``apb_pslverr``. SW_START gives exactly one start pulse,
       and a write without it gives none.
   * - ``regs_int_clear``
     - PROG_END is set by its event and raises ``irq`` when enabled. Writes of INT_ENABLE and
       CTRL leave it set, and only INT_CLEAR clears it.
   * - ``regs_fail_overflow``
     - 17 entries into the 16-entry fail log give LEVEL 16 with VALID and OVERFLOW. OVERFLOW
       stays set through 15 pops and is clear, with VALID, after the last one.
   * - ``regs_counters``
     - OVERRUN, LINK_ERRORS, UNDELIVERABLE and AXI_ERRORS count single events and saturate,
       OVERRUN and LINK_ERROR set their interrupts, and a write to a counter answers PSLVERR.
   * - ``regs_clear_refused``
     - A refused start sets the sticky STATUS.START_REFUSED and its interrupt.
       CTRL.CLEAR_REFUSED clears the STATUS bit only, with no start or abort pulse.
   * - ``regs_alarm_clear``
     - ``fc_alarm`` is low after reset and follows ALARM_STATUS.PROGRAM after a failing program
       (PROG_RESULT FAIL). Only the PROGRAM clear bit of ALARM_CLEAR clears it.
   * - ``regs_parity``
     - A flipped parity bit of each protected register in turn sets its PARITY_STATUS bit, the
       interrupt and the alarm, which stay until the register is rewritten and are then cleared.
   * - ``regs_fail_log``
     - Entries come out in order with all their fields and set the FAIL_LOG interrupt. A pop
       of an empty log changes nothing, 20 entries into the 16 places drop the newest, and an
       entry that arrives after a pop from the full log is kept.
   * - ``regs_fail_log_int``
     - The log is filled to 16 and FAIL_LOG cleared, with only FAIL_LOG enabled. One more entry
       with no pop gives OVERFLOW, LEVEL 16 and the head unchanged, with FAIL_LOG and ``irq``
       clear. A pop gives LEVEL 15 with the bit still clear, and the next entry sets the bit and
       ``irq``. An entry that meets a ``FAIL_POP`` on the full log is written and sets the bit.
       The drain returns the entries in order with the right LEVEL, and OVERFLOW holds until
       the log is empty.
   * - ``regs_apb_rules``
     - Error responses for unmapped addresses and read-only registers with no side effect,
       zero reads of write-only registers, reset values, field masks, byte strobes and ignored
       address bits, and the configuration outputs.
   * - ``regs_power_fails``
     - POWER_FAILS counts per domain and saturates, is read only (PSLVERR on a write) and
       raises no interrupt.
   * - ``regs_inject_verdict``
     - VERDICT per domain with its wrapping session count, and INJECT.ARM cleared by the host
       alone and against an APB write.
   * - ``regs_group_regs``
     - GROUP_STATUS shows every field of the scheduler's group state, and GROUP_LINK_ERRORS
       counts group link errors, saturates at 255, sets LINK_ERROR and leaves LINK_ERRORS
       unchanged. Both answer a write with PSLVERR.
   * - ``regs_repair_regs``
     - Reset values of REPAIR_BASE, REPAIR_AUTO_EN and REPAIR_WEIGHT in two instances with
       different parameters, written fields at the scheduler outputs, one REPAIR_REQ pulse per
       written 1 with a zero read, REPAIR_STATUS with done, pending and the last verdict of
       every domain (PSLVERR on a write), and MEM_FLAGS set by the ENDED word and cleared at
       the next admission.
   * - ``regs_repair_events``
     - A passing or aborted repair raises nothing. FAIL and ERROR set REPAIR_FAIL and the REPAIR
       alarm, ``irq`` follows the enable, a clear in the cycle of the event keeps the bit, and a
       power return of any domain sets POWER_RETURN.
   * - ``regs_launch_regs``
     - SCAN_EN_ONE_CYCLE shows the ``ScanEnOneCycle`` parameter of two instances with
       different values, LAUNCH_SKIPS counts single and back-to-back skip pulses without an
       interrupt or alarm, saturates at 0xFFFF and holds there, both answer a write with
       PSLVERR, and ``rst_n`` clears the count.

The register block checker ``jlb_regs_chk`` asserts that an entry written to the fail log sets
``INT_STATUS.FAIL_LOG`` in the next cycle (``a_fail_log_int_written``), and that the bit never
rises after a cycle in which the log writes nothing, as when an entry is dropped on a full log
(``a_fail_log_int_only_written``). Its cover point ``c_entry_dropped_fail_log_clear`` marks an
entry dropped on a full fail log while FAIL_LOG is clear (`Cover Points`_).

Launch Rule in the Scheduler
----------------------------

``tb_sched`` runs ``jlb_sched`` with its checker against a memory and an idealized ring and
endpoint. ``tb_sched_scan_en`` is the same bench with ``ScanEnOneCycle`` 4'b1010, so domains 0
and 2 lack a one-cycle scan enable. The scheduler checker asserts that an admitted LOGIC
descriptor never breaks the launch rule, that an admitted MEMORY descriptor never has the
launch bit, that a launch-rule skip reports ERROR, and that the skip pulse to the register block
comes once per skipped descriptor. It also asserts that no read request (``a_fetch_req_reset``)
and no admission pulse (``a_admit_pulses_reset``) is raised in reset, and these two are checked
during the reset as well. The tests are listed below.

.. list-table:: Scheduler launch rule tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``sched_launch_mode``
     - Every domain with a one-cycle scan enable. LOS with settle 0 and 2 and LOC with settle
       0 run, and the ``EP_CFG0`` write of each carries its launch bit and settle. A MEMORY
       descriptor with the launch bit is skipped with ERROR, sends nothing to the ring and
       gives one skip pulse.
   * - ``sched_launch_skips``
     - ``tb_sched_scan_en``. A LOS descriptor on domain 0 and a settle 0 descriptor on domain
       2, each followed by one that runs, a group {1,2,3} skipped once per member before the
       running session of domain 2 ends, a LOS descriptor on domain 1 that runs, a MEMORY
       descriptor with the bit, a LOS descriptor too heavy for the budget (counted once), a
       descriptor only too heavy (not counted) and a LOS descriptor on domain 3 that runs. The
       ERROR reports come in program order, every domain gets exactly one configuration write,
       and five skip pulses are given.

Group Sessions
--------------

The testbench ``dv/tb/sched_extra/tb_sched_group.sv`` runs ``jlb_sched`` with its checker
against a memory, an idealized ring host with the group channel, and one endpoint model per
domain written from the session states of the specification. A group write is applied to every
powered member of its mask, an endpoint that is not a group member discards group pushes, every
pattern takes a seed at its start and every window end a golden, and a push into a full buffer is
an error. Each endpoint reports its state and used counts in tagged status words. The ring host
checks that the ``len`` of every WRITE equals its payload words and that a READ carries none,
and in the backpressure tests it refuses group beats in a fixed 16-cycle pattern. Every test
ends with an ordinary descriptor that must pass. The tests are listed below.

.. list-table:: Group session tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``sched_group_stream2``, ``sched_group_stream3``, ``sched_group_stream4``
     - Groups of two, three and four members with different isolation times. The group
       requests begin with the configuration and the mask of the table, START precedes GO, every
       member applies every seed and golden of the tables in order, every table word is read
       once, and the members' own channels carry no setup WRITE. Member 3 isolates past
       ``STATUS_TIMEOUT``, so every other member waiting in WAIT_GO must poll its status.
   * - ``sched_group_slowest``
     - One member runs at less than half the pattern rate of the other. Neither buffer
       overflows and both members apply every entry.
   * - ``sched_group_left_go``
     - A member's isolation fails before WAIT_GO. GO goes to the other two, which pass, and the
       failed member reports ERROR.
   * - ``sched_group_leave3``, ``sched_group_leave2``
     - A member ends with ERROR after three patterns. The later refills leave it out of the
       mask, which in a group of two is the mask of the remaining member alone, and the other
       members pass without an overflow at the member that left.
   * - ``sched_group_leave_broken``
     - In a group of two with 150-cycle patterns and ``STATUS_TIMEOUT`` 30, the link of one
       member breaks in a gap after a refill. Its own channel and every group request naming it
       fail with ``link_error`` from then on, and its STATUS is lost. Its status poll fails,
       so it leaves through its own abort path with ERROR and no group request is sent in
       between. Every later refill goes to the remaining member alone, which applies all 10
       seeds and goldens and passes, no group request fails, and the abort line of the member
       that left is low at the end.
   * - ``sched_group_leave_at_start``, ``sched_group_leave_with_start``
     - In a group of two, the status poll of one member fails with ``link_error`` in the cycle
       before the group START leaves the group context, or in the cycle it would leave. The
       START and every later group request name the remaining member alone, the member that
       left reports ERROR, the other passes, and the domain of the member that left is back in
       IDLE or ENDED 200 cycles after the program.
   * - ``sched_group_ended_refill``
     - In a group of two, one member's tagged ENDED with ERROR arrives in the cycle a refill
       would be formed. That refill and every later group request go to the remaining member
       alone, which applies all 10 seeds and goldens and passes, and the member that ended
       reports ERROR.
   * - ``sched_group_leave_in_mask``, ``sched_group_lead_leave_in_mask``,
       ``sched_group_leave_in_preload``, ``sched_group_leave_at_go``
     - In a group of two, the status poll of one member fails with ``link_error`` in the cycle
       the mask, a preload push or GO would be formed. In the lead case the member that leaves
       is the lowest one, whose queues serve the group. That request and every later group
       request go to the remaining member alone, exactly one GO is sent, the remaining member
       applies all 8 seeds and 4 goldens and passes, and the member that left reports ERROR,
       is back in IDLE or ENDED and has its abort line low.
   * - ``sched_group_ended_at_go``
     - As ``sched_group_leave_at_go``, with a tagged ENDED of verdict FAIL instead of the link
       error. GO goes to the remaining member alone and the member that ended reports FAIL.
   * - ``sched_group_leave_after_start``
     - In a group of two, the status poll of one member fails with ``link_error`` in the cycle
       after the group START is formed, so the START names it. Its endpoint model drops the
       START under the abort line with ``RESP_OK`` and is never isolated. The group completion
       carries no error, exactly one GO goes to the other member alone, which passes, and the
       member that left reports ERROR. Both domains are back in IDLE or ENDED and both abort
       lines are low.
   * - ``sched_group_abort_at_go``, ``sched_group_abort_leave_at_go``,
       ``sched_group_abort_ended_at_go``
     - A software abort meets the GO condition, alone, with one member's own ``link_error``, or
       with its tagged ENDED of verdict PASS in the same cycle. GO is not sent and no group
       request is formed from the abort on. The other member reports ABORT, the member that
       ended ABORT, and the member with the link error ERROR, as the specification gives for an
       abort and an error cause in the same cycle. The next program passes.
   * - ``sched_group_reset_leave``
     - ``rst_n`` asserts in the cycle a member's tagged ENDED arrives at a refill, and the
       endpoint, host and memory models are reset with it. Until the next program starts
       GROUP_STATUS reads zero, no request is offered and no abort line is high. The program
       started at once runs the same group with every request to both members, reads every
       table word once, and both members apply every entry and pass.
   * - ``sched_group_backpressure``, ``sched_group_memory_backpressure``
     - The group channel refuses beats. A group of three applies every seed and golden once in
       order and passes, and a MEMORY group sends its configuration, setup block, START and GO
       with the right payloads. Every request's ``len`` equals its payload words.
   * - ``sched_group_backpressure_ended``
     - As ``sched_group_ended_refill``, with the group channel refusing beats.
   * - ``sched_group_leave_lead``
     - The lowest member, whose queues serve the group, ends after two patterns. The other
       members still apply every entry, the tables are read once, and the lowest member's
       domain gets no configuration until the group context is idle.
   * - ``sched_group_budget_wait``
     - A group whose weight times members does not fit beside a running session waits at the
       head, and no later descriptor passes it, until that session has ended.
   * - ``sched_group_fail_drain``
     - A member fails three windows. Its context reads and removes each fail FIFO entry on the
       member's own channel, the fail log receives them in window order with every field, and
       the member reports FAIL while the other passes.
   * - ``sched_group_skips``
     - Weight times members over the budget (ERROR), a powered-down member (NOT_RUN) and a
       single member (ERROR), each reported once per member in member order and each followed
       by an ordinary descriptor that passes, then a group of exactly the budget that passes.
   * - ``sched_group_link_error``, ``sched_group_code_error``, ``sched_group_axi_error``,
       ``sched_group_power_loss``
     - A group completion with ``link_error``, a group completion with ``RESP_BUSY``, a read
       error on the seed table and a member's power loss each end every member with ERROR, and
       the endpoints are left idle.
   * - ``sched_group_abort_setup``, ``sched_group_abort_run``
     - A software abort during the setup and during the run ends every member with ABORT and
       the program with ABORTED. The next program passes with no further group request.
   * - ``sched_group_memory``
     - A MEMORY group sends the configuration, the setup block, START with both masks and GO,
       and both members pass.
   * - ``sched_group_memory_unrepaired``
     - A member's automatic repair fails at boot, so its MEMORY group is skipped with ERROR for
       both members and sends nothing, and an ordinary descriptor passes.
   * - ``sched_group_member_status_early``
     - Group of domains 1 and 2 with ``STATUS_TIMEOUT`` 8, the group START completion 80 cycles
       after the request, isolation taking 19 and 40 cycles, and two more tagged words from
       each member before the completion, then an ordinary descriptor on domain 3. No READ of
       ``EP_STATUS`` leaves a member's channel within ``STATUS_TIMEOUT`` cycles of a word with
       the tag of the group START. Before the completion each member sends at least three
       tagged words and its channel carries at least one poll. Both members apply their tables,
       and all three sessions pass.

The scheduler checker adds ``a_one_group_session``, ``a_group_request``,
``a_group_no_left_member``, ``a_group_go_ready`` and ``a_group_ended_leaves``, and counts the
group weight in ``a_admit_within_budget`` and ``a_admit_budget_in_force``. Its cover points
``c_group_*`` name every group request type, groups of two, three and four, a mask change, a
request to one remaining member, a member leaving, each group error, GO with and without a
member that left, and each group skip. Every one of them is hit in ``make coverage``
(`Cover Points`_). ``sched_group_leave2`` and ``sched_group_leave_broken`` send the requests to
one remaining member that ``c_group_one_member`` needs.

Status Polls in the Scheduler
-----------------------------

The scheduler checker asserts that a READ of ``EP_STATUS`` leaves a domain channel only after
``STATUS_TIMEOUT`` cycles without a status word carrying the session tag
(``a_poll_after_quiet``). Every such word that arrives after START was sent counts, also one
that arrives before the START completion, and for a group member the group START counts as the
START of every member it names. The test below in ``tb_sched`` and
``sched_group_member_status_early`` in ``tb_sched_group`` (`Group Sessions`_) also follow the
channels themselves and fail a poll that leaves within ``STATUS_TIMEOUT`` cycles of a tagged
word. Both are in ``dv/tb/sched_extra/tests.txt``.

.. list-table:: Scheduler status poll tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``sched_status_before_start_cpl``
     - Two LOGIC sessions on domain 2 with ``STATUS_TIMEOUT`` 12 and each START completion 36
       cycles after the request. A tagged ISOLATE and a tagged RUN word arrive before the
       completion and another RUN word after it, and the ENDED word is held until polls have
       run after the completion. No poll leaves within ``STATUS_TIMEOUT`` cycles of a tagged
       word, at least four tagged words and two polls come before the START completions, and
       both sessions and the program pass.

Fail Log
--------

The testbench ``dv/tb/cov_extra/tb_fail_fifo.sv`` drives ``jlb_cmp_fail_fifo`` alone against a
reference queue of its own. It reaches a push and a removal in one cycle at every count, which
the larger testbenches meet only by chance. Its tests are listed in
``dv/tb/cov_extra/tests.txt``, shown below. The same list holds the tests of the chain buffer
unit bench (`Chain Buffer Unit Bench`_).

.. list-table:: Fail log tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``cov_fail_fifo_1``, ``cov_fail_fifo_2``
     - Push with removal in one cycle at every count, stale and wrong removal index, clear
       with entries held, and random traffic on seeds 1 and 2. Every removed entry and count
       must equal the reference queue.

March Engine and Repair Chain
-----------------------------

``jlb_mbist`` and ``jlb_bisr`` each have a unit testbench in ``dv/tb/mbist``, with the checkers
``jlb_mbist_chk`` and ``jlb_bisr_chk`` bound (``rtl/chk/mbist_chk.f``). ``tb_mbist`` holds up to
eight memories with random contents, a stuck-at fault per memory at one address or at every
address, and read data returned at the latency of each memory and random in every other cycle,
so that a compare in the wrong cycle fails. Its reference is written from the chapter Memory BIST
and Repair of the interface specification. It checks every operation at the bus in every cycle,
then the fail flags, the failing read count and the fail log against the reference, and the run
length against the specification's cycle count. ``tb_mbist_sat`` is the same bench with a 4-bit
failing read count, so that the count reaches its maximum in a short run. ``tb_bisr`` holds a
repair chain of settable length with an optional stuck or cut stage, and checks the shift, update
and serial ports against the rules of the repair chain. Neither unit keeps a copy of the
endpoint's setup block or repair image, so ``a_setup_held`` and ``a_image_held`` check that the
setup block, background enable, image and length do not change while the unit is busy. In the
unit benches they hold by the testbench's own order, and in the cluster and top-level tests
they check the endpoint's refusal of these writes during a session. The tests are listed below.

.. list-table:: March engine and repair chain tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``mbist_march_c_minus``, ``mbist_march_ss``
     - March C- on four memories and March SS on three, of different geometries and read
       latencies, each with two sets of backgrounds and no fault, all passing
   * - ``mbist_cycles_1024``
     - March C- on one memory of 1,024 words with read latency 3, run length against the
       specification's count
   * - ``mbist_stuck_overflow``
     - A stuck bit at one address of one memory and a stuck data bit at every address of another,
       which overflows the fail log
   * - ``mbist_count_saturate``
     - As ``mbist_stuck_overflow`` in ``tb_mbist_sat``, the count held at its maximum
   * - ``mbist_abort``
     - Abort in the select cycle, mid-operation, in the drain, in the cycle before test enable
       falls and at the second memory's select, each followed by a full run that must pass
   * - ``mbist_reset``
     - Reset in the select cycle, mid-operation and in the drain, the memory outputs low before
       the next edge, and a run started in the first cycle after the release
   * - ``mbist_log_remove``
     - A stuck data bit with the log head removed during the run at three rates, so that pushes
       and removes meet, also on a full log
   * - ``mbist_random_1`` to ``mbist_random_3``
     - Random algorithms, geometries, latencies, backgrounds and faults on three seeds, the first
       run with all eight elements
   * - ``bisr_pass``, ``bisr_wrong_length``
     - Images into chains of the set length and of a shorter and a longer one
   * - ``bisr_mismatch``, ``bisr_broken_chain``
     - Stuck stages against an image bit of the other value, and a cut chain, with no update
   * - ``bisr_abort``
     - Abort in the load, in each pass and its turn, at the last shift and in the tail, up to the
       cycle before the update of a 30-bit chain
   * - ``bisr_reset``
     - Reset in each pass and in the tail, then a run started in the first cycle after the
       release

The collar, SRAM and repair chain models of the top-level testbench have a bench of their own,
``tb_memmodel`` in ``dv/tb/memmodel`` (``memmodel_march``, ``memmodel_repair``,
``memmodel_chain``), which runs them against the memory part of the model before any RTL
(`Collar Models`_).

Ring Testbench
==============

Ring Bench
----------

The ring testbench ``tb_ring`` contains the host, four nodes with node identifiers 0 to 3, and
four endpoint links. Behind each endpoint link a register model holds 2,048 words. It answers a
read in the cycle after the request, returns ``RESP_BAD_ADDR`` for addresses from ``0x7C0`` up,
and raises a status change at random intervals with a running tag in its status word. A fault
injector is placed on each of the five ring links (host to node 0, between the nodes, and node 3
to the host). It chooses a packet by opcode, by node (the destination of a request or the source
of a response), by length and by rate, and flips one data bit of the header, of a payload word,
of the trailer or of any word. The testbench also drives each domain's ``dom_pwr_on`` and the
controller reset. Each endpoint link is reset by the controller reset combined with its domain's
power flag. The ring host, node and delivery checkers are bound in every ring test
(`Ring Delivery`_).

Five channel drivers present requests at random intervals. A domain channel sends to its own
destination with noise in the command's dst field, and the external channel sends to a random
destination. Every payload word of a WRITE carries the number of its request, so each applied
word names its request.

Ring Checks
-----------

The reference is written from the interface specification (Scan Network and Endpoint Link
Rules) and never reads design state. The host numbers the requests for one destination in the
order it accepts their first beats, and that order is the reference order of the destination.
The checks are listed below.

.. list-table:: Ring reference checks
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - Application order
     - A WRITE is applied at its own destination only, with its address, length and data, at
       most once, and after every WRITE to that destination that is earlier in the reference
       order.
   * - WRITE completion
     - A WRITE that completes without ``link_error`` has been applied exactly once. Its code is
       the most severe code of the WRITEs that the STATUS retiring it acknowledges, each of
       them ``RESP_BAD_ADDR`` when it touches a refused address and ``RESP_OK`` otherwise. A
       WRITE that completes with no STATUS acknowledging it is reported.
   * - READ completion
     - A READ that completes without ``link_error`` carries, in its first ``len`` words, the
       register contents returned by one of its executions at its destination, and that
       execution came before any WRITE that is later in the reference order was applied.
   * - Channel order
     - Every channel gets exactly one completion per request, in request order, with the opcode
       of the request. Completion words past the data of a READ are zero, and so are all words
       of a WRITE completion and of a ``link_error`` completion.
   * - Link errors
     - ``link_error`` is accepted only where the test expects a failure, and carries
       ``RESP_OK``. A request must complete with ``link_error``, and is never applied, when it
       is accepted while its destination is under persistent request corruption or powered
       down, or when a channel 4 request names a destination above 3. A request accepted while
       every response of its destination is lost must complete with ``link_error``.
   * - Progress
     - A request completes within 4,000 cycles of being presented when no fault is injected,
       and within 4 x (attempt limit + 1) x (response timeout + 200) + 4,000 cycles otherwise.
       A request outstanding when its domain loses power completes within 100 cycles.
   * - SYNC
     - The first request to a destination after reset, after a link error and after its power
       returns is SYNC. Nothing else is sent to that destination until a STATUS or NACK with
       sequence number SYNC + 1 and a good CRC has returned.
   * - Host output
     - Every request has source 15, a destination 0 to 3, a legal length and a good CRC, except
       the one corrupted by the safety-test injection. No request is sent more often than the
       attempt limit (retries are recognised by destination, sequence number, opcode, length
       and address).
   * - Window
     - A request is sent for the first time only when its sequence number is less than 4 ahead
       of the newest acknowledgement from its destination that has reached the host (STATUS or
       NACK sequence number, RDATA sequence number + 1, or the last SYNC).
   * - READ barrier
     - Nothing younger than a READ is sent to its destination until an RDATA with the READ's
       sequence number and a good CRC has reached the host.
   * - Endpoint STATUS
     - Every applied WRITE is followed by a STATUS header leaving its endpoint within 300
       cycles, unless the endpoint is reset first.
   * - Status reports
     - Every STATUS with a good CRC that reaches the host is reported once, in order, on its
       domain's ``host_sched_status`` with its payload.
   * - Idle
     - ``host_sched_idle`` of a destination is never high for 8 cycles while a request of its
       own domain channel, fully accepted more than 8 cycles before, has no completion. It is
       high for every destination at the end of a test.
   * - Undeliverable
     - ``host_regs_undeliverable_p`` pulses once for every packet that reaches the host with a
       destination other than 15.
   * - Links
     - Every link carries whole packets, each from sop to eop. A packet has its words in
       consecutive cycles, except a request when a channel presents a beat late, and a packet
       with a good CRC has the length given by its header. No node delivers a packet while its
       domain is powered down, and no endpoint link accesses registers while in reset.
   * - Reset
     - The host raises no ready and no completion during reset. A request that was accepted
       before a reset is dropped with the reset and is never applied after it.
   * - End of test
     - Nothing is outstanding and every completed WRITE was applied exactly once.

Ring Tests
----------

Each test is one run of ``tb_ring`` with ``+test=NAME`` and prints ``TEST PASSED`` or
``TEST FAILED`` with the first error. A watchdog ends a run after 600,000 cycles. The host runs
with an attempt limit of 12 and a response timeout of 400 cycles unless stated otherwise. Random
traffic is 60% WRITEs of 1 to 16 words and 40% READs of 1 to 4 words over 64 addresses, with 20%
idle cycles between requests. The lines of ``dv/tb/ring/tests.txt`` run each test on fixed seeds
under the names given in the table below.

.. list-table:: Ring tests
   :header-rows: 1
   :widths: 18 28 34 20

   * - Tests
     - What it checks
     - Stimulus
     - Checker
   * - ``ring_random_*``, ``ring_response_fields_1`` (``+test=random``)
     - Delivery once, in order, only to the destination, under bit errors of every packet type.
       Completions in order. No starvation.
     - 250 requests on each of the five channels (``+nreq``). One bit flip per 65536 / rate
       packets on every link (``+rate``), in any word, the header or the trailer (``+place``).
       Beat gaps inside a request on the channels (``+beat_gap_pct``), which may leave idle
       cycles inside a request packet but never inside a response. The storm runs flip a
       quarter of all packets with an attempt limit of 3, and the resend runs set a response
       timeout of 40 or 80 cycles, below the loaded round trip. Both accept ``link_error``.
       ``ring_response_fields_1`` runs without faults.
     - All ring checks. ``ring_response_fields_1`` also checks that every good response
       carries ``addr`` 0.
   * - ``ring_dr2_1`` to ``ring_dr2_3``
     - Every READ answered exactly once with correct data while RDATA and STATUS are lost
     - 70% READ traffic over 16 addresses with WRITEs of 1 to 4 words. 18% of RDATA and STATUS
       corrupted on the return link, 12% of those from nodes 0 and 1 between nodes 1 and 2.
     - READ checks, at least 10 RDATA and 10 STATUS corrupted
   * - ``ring_attempt_limit_1``, ``_2``
     - Every request to a destination under persistent corruption completes with
       ``link_error``. Other destinations are unaffected. SYNC first and recovery afterwards.
     - Attempt limit 3, timeout 300 cycles. Every request to one destination (``+dst``)
       corrupted on the host link for 6,000 cycles, then no faults.
     - Link error pulses on that destination only, send count, progress of the others
   * - ``ring_sync_fail_1``, ``_2``
     - A link error taken while a SYNC is outstanding, with the link clean at once afterwards
     - Attempt limit 2. Every request to ``+dst`` corrupted until the second link error.
     - SYNC rule, application order
   * - ``ring_power_1`` to ``_4``, ``ring_power_glitch_1``, ``_2``
     - Outstanding requests fail at power-down, no delivery while down, other traffic
       forwarded, SYNC first at power-up
     - Each domain in random order powered down in mid-traffic, then up, for 1,500 cycles or
       for 1 or 3 cycles (``+down``). A request on the domain channel and on channel 4 while it
       is down. Traffic again in the first cycle after power-up (``+up_wait``).
     - 100-cycle failure bound, no link error pulse, node delivery, SYNC rule
   * - ``ring_undeliverable_1``
     - A header corrupted into an unused destination returns to the host and is reported. The
       request is retried and delivered.
     - Header bit 30 flipped once on a request to each destination (dst 4 to 7) and once on a
       response from each endpoint (dst 11)
     - 8 undeliverable packets and 8 pulses, no ``link_error``
   * - ``ring_inject_1``
     - The safety-test injection corrupts exactly one request of the chosen op to the chosen
       destination, which is retried, and ``host_regs_inject_done_p`` pulses once.
     - WRITE and READ to each destination in turn, then SYNC to destination 2 after a power
       cycle. The testbench clears ``inject_arm`` at the pulse.
     - Bad-CRC requests at the host output, one pulse per arming
   * - ``ring_reset_1``, ``_2``
     - Controller reset in mid-traffic, requests presented during reset and in the first cycle
       after it
     - Resets of 8 and 3 cycles under traffic, then a reset with a request held on every
       channel through it, then 300 requests a channel
     - Reset checks, SYNC rule, held requests complete
   * - ``ring_codes_1``
     - Refusal codes reach the completion of the request that caused them, and channel 4
       requests to destinations 7 and 15 fail.
     - One request at a time. WRITEs inside, into and across the refused range, READs inside
       it.
     - WRITE and READ codes, ``link_error``
   * - ``ring_code_lost_1``
     - A refused WRITE is reported as refused although its first STATUS is lost.
     - One refused WRITE to each destination with its STATUS corrupted once
     - Completion code ``RESP_BAD_ADDR``
   * - ``ring_model_m1_1`` to ``ring_model_m4_2``, ``ring_model_p1_1``
     - The cases M-1 to M-4 and P-1 of `Protocol Model Check`_
     - As given in the table of model cases
     - All ring checks, with every request of M-4 failing during the loss and the injected
       WRITE of P-1 failing
   * - ``ring_model_cases_1``
     - Directed replay cases on each destination
     - READ, WRITE and READ of the same words with the RDATA lost. WRITE, READ, WRITE with the
       STATUS lost. A refused WRITE followed by a corrupted one under passing traffic. Eight
       bad packets at one endpoint. SYNC lost and then its STATUS lost.
     - All ring checks, with the WRITE codes of the WRITE completion rule
   * - ``ring_bad_dst_1``
     - Channel 4 requests to a node that does not exist
     - Under random traffic on all channels, 24 channel 4 requests name a node from 4 to 15
     - Each is taken with all its beats, never reaches the ring, and completes with
       ``link_error`` within the progress bound
   * - ``ring_idle_offer_1``, ``_2``
     - ``host_sched_idle`` with requests waiting at the channels behind long writes
     - Random traffic with long WRITEs, so that requests wait at the channels while the builder
       is busy, with ``+gap_pct=40`` in ``ring_idle_offer_2``
     - A command beat shown on any channel keeps its destination's idle flag low from the next
       cycle on, whether or not the builder takes it
   * - ``ring_queue_full_1``, ``_2`` (``+test=queue_full``)
     - An in-sequence READ that finds the endpoint transmit queue full is dropped. It is not
       applied and gets no response, and the READ still completes with data. A READ runs once
       for every delivered copy that finds room in the queue and never for one that finds it
       full.
     - READs of 4 words, each at its own address, with a short response timeout so that the
       host sends duplicates, while the other domain channels load the link into the node.
       The testbench holds the endpoint's packets off the ring, so the queue fills behind the
       hold, and keeps it full for three response timeouts. It then lets one RDATA out, keeps
       it on the return link until a resent READ has taken the freed slot, and releases it.
       ``ring_queue_full_1`` sends 40 READs to destination 3 with a timeout of 24 cycles
       beside READs of 4 words on channels 0 to 2. ``ring_queue_full_2`` sends 120 READs to
       destination 0 with a timeout of 56 cycles beside WRITEs of 1 to 16 words on channels 1
       to 3 (``+write_load``). Then the hold and the load are removed, the timeout returns to
       400 cycles and one WRITE is sent.
     - The testbench's count of the destination's queue (a slot for each read at the register
       port, freed when its RDATA header leaves) never above 4 and at 4 behind the hold. The
       kept RDATA captured once and released, and its slot taken again before the release.
       RDATA in execution order with the ``seq`` of its READ. Every read claimed by a
       delivered copy of its READ, and no executed ``seq`` ahead of the expected sequence
       number of the specification. At least one in-sequence copy that arrives while the held
       queue is full for all 8 cycles after its trailer and that no read claims. For every
       READ, its runs at the register port are at least one, at most its copies less those
       that found the queue full, and at least its copies that found room. Every READ completes
       without ``link_error``, the queue ends empty and the final WRITE is applied once.
   * - ``ring_power_report_1``, ``_2``
     - Every request failed by a power loss is counted by its own
       ``host_regs_power_fail_p`` pulse, and no other failure is.
     - Power-downs in mid-traffic, of 3 cycles in ``ring_power_report_2`` (``+down=3``)
     - One pulse per request failed by the power loss, at least one such request
   * - ``ring_throughput_1``
     - Words per cycle on every link with four destinations loaded, packets at one word per
       cycle through the host and every node
     - Back-to-back WRITEs of 3, 16 and 1 words and READs of 4 words on the four domain
       channels, measured over 4,000 cycles after 500 cycles of warm-up
     - Host link at least 20/38 words per cycle with 3-word WRITEs

The ring host, node and delivery checkers are in the ring file list and run in every ring test.
The endpoint link checker is added to the ring build only by ``make coverage``, and in
``make test`` it runs in the top-level tests.

A node starts an insertion only with its insertion FIFO empty, and the FIFO drains only in cycles
in which nothing passes the node. Every request delivered to the node gives the FIFO two free
cycles, so corrupted requests and their NACKs alone never fill the queue. Whether duplicate
READs under load fill it depends on the insertion timing of the node, so the queue tests fill it
by construction. The testbench closes the link from the endpoint to its node at a packet
boundary (``tx_hold``), and the RDATA of the first READs and of their resent copies fill the
queue behind it. Every copy that arrives later meets a full queue for as long as the hold lasts.
The host sends nothing younger than a READ before its RDATA, so the copies under the hold are
copies of the oldest READs. To bring an in-sequence READ to the full queue, the testbench lets
one RDATA out and keeps it in a hold stage of the return link until a resent copy has taken the
freed slot. Once that RDATA is released the host sends the next READ, which meets the queue full
again. The load on the other channels keeps the link into the node busy, as in traffic. A
timeout of 24 cycles is used in ``ring_queue_full_1`` because timeouts of 8 and 16 cycles made
the background READs run out of attempts.

The runs of each READ are counted at the register port, where its address names it. The
specification does not give the cycle in which a slot frees, so the testbench also counts each
slot until its RDATA trailer leaves. A copy is taken to have found room when that count, plus
the copies that arrived in the 8 cycles before it, is below 4, because a copy is decided within
8 cycles of its trailer. Copies that found neither room nor a full queue arrived while a slot
was leaving or close behind another copy, and for them only one run at most is checked. The
counts printed by the two tests in ``make test`` are listed below.

.. list-table:: Queue full counts (make test)
   :header-rows: 1
   :widths: 52 24 24

   * - Count
     - ``ring_queue_full_1``
     - ``ring_queue_full_2``
   * - READ copies delivered to the endpoint
     - 486
     - 665
   * - Reads at the register port
     - 169
     - 498
   * - Copies that found room, found the queue full, found neither
     - 169, 160, 157
     - 498, 14, 153
   * - Copies dropped on a full queue and claimed by no read (in sequence)
     - 159 (11)
     - 14 (12)
   * - In-sequence copies dropped while the held queue was full
     - 2
     - 3
   * - Cycles with the queue at 4, peak count
     - 7,593, 4
     - 14,982, 4

Link Load
---------

The figures below were measured by ``make test`` (``ring_throughput_1``) with four destinations
loaded and no faults. Each is the fraction of cycles in which the link carried a word. The host
link carries the requests, and each later link carries the requests for the nodes downstream plus
the responses of the nodes upstream.

.. list-table:: Link load in words per cycle (make test, ring_throughput_1)
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Traffic
     - Host to node 0
     - Node 0 to node 1
     - Node 1 to node 2
     - Node 2 to node 3
     - Node 3 to host
   * - WRITE 3 words
     - 0.952
     - 0.861
     - 0.772
     - 0.682
     - 0.593
   * - WRITE 16 words
     - 0.948
     - 0.751
     - 0.559
     - 0.367
     - 0.173
   * - WRITE 1 word
     - 0.948
     - 0.952
     - 0.955
     - 0.958
     - 0.962
   * - READ 4 words
     - 0.308
     - 0.469
     - 0.629
     - 0.790
     - 0.945

The smallest gap between words on the host link is 0 cycles with WRITEs of 3 words and of 1
word, 1 cycle with WRITEs of 16 words and 4 cycles with READs. With 3-word WRITEs the host link
carries 0.952 words per cycle, against the 20/38 (0.53) that four domains reseeding every pattern
need.

Group Delivery Tests
--------------------

The testbench ``tb_ring_group`` checks group delivery on the ring of four nodes and four
endpoint links of ``tb_ring``, with the same register models and fault injectors, and with a
stand-in for the host written from the interface specification, sections Host Rules and Host
Group Rules. The stand-in keeps a window of four requests for each destination and one for
the group stream. It sends SYNC and GSYNC first, counts a member's group acknowledgement only
once it reports GSYNC + 1, retires a group entry when every powered member of its mask has
acknowledged it, and resends on NACK and after a timeout of 400 cycles. It consumes every packet
that returns to it. The host's own group channel is tested in `Host Group Channel Tests`_.

The reference checks are listed below. They are written from the specification and never read
design state.

.. list-table:: Group delivery checks
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - Application
     - Every GWRITE is applied by every member that was powered when it entered the window, once,
       in window order, with its address, data and ``link_ep_wr_group`` high, and by no other
       endpoint. Every WRITE is applied as in `Ring Checks`_, with ``link_ep_wr_group`` low.
   * - Removal
     - No group word leaves the highest member of the packet's mask when that member was
       powered at the edge that took the header. A group packet returns to the host only when
       its highest member was powered down at that edge.
   * - Responses
     - STATUS and NACK carry zero in ``addr`` bits 10:4 and RDATA has ``addr`` 0.
   * - End of test
     - Every request has been applied by every endpoint that had to apply it.

``jlb_snet_node_chk``, ``jlb_snet_ring_chk`` and ``jlb_ep_link_chk`` are bound in every run.
A node decides on the header of a group packet and holds that decision to the trailer, whatever
``dom_pwr_on`` does meanwhile. The group assertions of the node checker
(``a_group_last_member_removes``, ``a_group_other_passes``, ``a_group_member_delivers`` and
``a_group_other_no_delivery``) therefore judge every word by the decision taken on its header.
The tests are listed below.

.. list-table:: Group delivery tests
   :header-rows: 1
   :widths: 22 40 38

   * - Tests
     - What it checks
     - Stimulus
   * - ``ring_group_rules_1``
     - GSYNC opening the group space at 5 with STATUS before any SYNC, GWRITE in sequence,
       duplicate with ``RESP_OK``, out of sequence dropped with no response, a refused word's
       code, NACK with both acknowledgements, SYNC and WRITE in their own space, a GSYNC to
       another mask, a GWRITE of length 0 with ``RESP_BAD_LEN``
     - Hand-built packets to mask ``0110``, each followed by a check of the responses
   * - ``ring_group_random_1``, ``_2``
     - The group ring checks above
     - 300 writes, 60% or 90% GWRITEs of 1 to 16 words to random masks of two to four
       members, the rest WRITEs of 1 to 4 words. STATUS requests of the register models in
       ``_2``.
   * - ``ring_group_crc_1``, ``_2``
     - The same under bit errors
     - One flip per 65536 / rate packets of every type on every link (rate 3000 and 8000)
   * - ``ring_group_power_1``
     - Bypass of a powered-down highest member (the packet returns to the host) and of a
       powered-down lower member, GSYNC before a member whose power returned
     - Masks ``1010`` with node 3 down, ``0110`` and ``1011`` with node 1 down, then random
       traffic with all powered
   * - ``ring_group_reset_1``, ``_2``
     - Reset in mid-traffic, a GSYNC header in the first cycle after the reset answered by every
       member with group acknowledgement 4, then random traffic
     - Random traffic with bit errors, reset after 800 to 3,000 cycles
   * - ``ring_group_g1_1``
     - G-1. A GWRITE of seq 0 after GSYNC(15) to node 3, and a WRITE of seq 0 after SYNC(15) to
       node 2, each applied once. A copy of each is then sent and the endpoint's power drops
       for one cycle while the copy is on the link into node 0. The copy is not applied and
       not answered, and the next GSYNC or SYNC opens the stream again.
     - Hand-built packets, one power drop per endpoint
   * - ``ring_group_unsynced_1``
     - An endpoint out of reset drops WRITE, READ and GWRITE without a response, answers a
       corrupted WRITE with NACK, and after SYNC(7) takes WRITE 8 but still drops a GWRITE
       until its first GSYNC
     - Hand-built packets to node 0 and mask ``0011`` after the first reset
   * - ``ring_group_power_inside_1``, ``_2``
     - The victim node delivers, passes or removes the whole packet as its header was judged,
       every stream stays framed, the packet returns to the host only when a powered-down
       highest member passed it, the other members apply the write and the victim answers
       nothing, and a following GSYNC and GWRITE reach every member
     - 72 GWRITEs of 6 to 18 words per run, eight masks with the victim on node 1, 2 or 3, the
       highest member in four and a lower member in four. The victim's ``dom_pwr_on`` falls
       (``_1``) or rises from a powered-down state (``_2``) after the header has reached it, at
       the first payload word, a middle word or the trailer, for 1, 2 to 29 or 30 cycles
   * - ``ring_group_proof_sim_1``, ``_2``
     - The harness of `Group Delivery`_ in the simulator with its concurrent assertions: seven
       group writes with a window of three, applied once and in order by both members, and the
       clean ring of the proof
     - Bit errors on 10% and 30% of the cycles of each link for 1,500 cycles, then none

Host Group Channel Tests
------------------------

``tb_ring_host_group`` runs the host's group channel against four behavioral nodes
(``tb_group_node``). Each holds a node and an endpoint link written from the specification (Group
Delivery at the Node and Endpoint Group Rules in the interface specification), so the host's group window is checked against the
rules alone, and the node and endpoint RTL are checked in `Group Delivery Tests`_. Each node refuses
writes to its own 16 addresses from ``0x700 + 16 * d`` with ``RESP_REFUSED``, so one member of a
group can refuse alone, and can send a STATUS every ``+status_period`` cycles with whatever
acknowledgements it holds. A fault on a link flips bit 0 of a trailer, either for a chosen number of
packets of one opcode or at a rate per 10,000 packets. The ring host checker is bound in every run.
The checks are listed below.

.. list-table:: Host group channel checks
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - Delivery
     - A group write completed without ``link_error`` was applied exactly once by every member
       of its mask, and no write was applied by a domain outside its mask or twice by any
       member. Each member applies group writes in request order. Unicast writes beside the
       group stream follow the same rules at their own destination.
   * - Completions
     - One completion per request, in order, with the request's opcode. ``link_error`` only
       where the test expects it, and always for a request that may not be sent.
   * - GSYNC
     - Every GWRITE sent for the first time has a mask inside the synchronized mask, which the
       testbench keeps from the GSYNC and GWRITE headers, the power flags and the group link
       error pulse. A resent group packet has a ``seq`` among the 4 before the next new one.
   * - Idle
     - ``host_sched_idle[d]`` is low while a request that names ``d`` has been offered and not
       completed, and ``host_sched_group_idle`` is low while a group request is.
   * - Returning packets
     - No ``host_regs_undeliverable_p`` pulse in any group test.

The tests are listed below. Each runs with an attempt limit of 15 and a response timeout of 400
cycles unless stated otherwise.

.. list-table:: Host group channel tests
   :header-rows: 1
   :widths: 22 78

   * - Tests
     - Stimulus and expected result
   * - ``ring_host_group_basic_*``
     - 120 group writes of 1 to 16 words over masks of two, three and four members, with
       unicast writes on the domain channels. One run with beat gaps and periodic STATUS.
   * - ``ring_host_group_mask_1``
     - Masks 1111, 0011, 0011, 0111, 0110, 1001, 1001 without faults: exactly 3 GSYNC.
   * - ``ring_host_group_crc_*``
     - 150 group writes with unicast traffic and one flip per 10,000 / rate packets of every
       type on every link.
   * - ``ring_host_group_crc_each_*``
     - One GSYNC, two GWRITE, two STATUS and one NACK corrupted on each of the five links.
   * - ``ring_host_group_lost_1``
     - 30% of STATUS and NACK lost on the return link, timeout 150 cycles.
   * - ``ring_host_group_attempt_*``
     - Attempt limit 3. Every group packet into one member corrupted: the four writes fail with
       ``link_error``, at least one group link error pulse, then exactly one GSYNC and success.
   * - ``ring_host_group_power_*``
     - A member powers down with 8-word writes outstanding: they fail without a pulse, a later
       request naming it fails without a send, the other members run as a smaller group, and
       one GSYNC follows its return.
   * - ``ring_host_group_return_*``
     - Node 3 powers down while a group packet to members 0, 1 and 3, or to all four, is on the
       link into node 2. The packet returns to the host, which gives no pulse. The mask of all
       four members equals the host's node number 15, and such a packet is dropped as a
       malformed response.
   * - ``ring_host_group_br1_*``
     - BR-1. Group {2,3} writes, {0,1} then moves the group space by 12, 14, 15, 16 or 17, and
       {2,3} runs again with its GSYNC corrupted on the link into node 3 (member 3 alone) or
       node 2 (both members): one GSYNC, every write applied once, in order, without
       ``link_error``.
   * - ``ring_host_group_g2_1``
     - G-2. GSYNC(0) to member 0 is held back on its way, as if still on the ring, while member
       0 loses power for 20 cycles. The request behind it fails, group {1,2} moves the space
       to 15, and member 0 is named again with GSYNC(15) and two writes. The held GSYNC is
       taken after 350 cycles of a 400-cycle timeout, or at once after member 0 has answered a
       later GSYNC. Both writes must be applied once, and the host output must end at group
       ``seq`` 2. Without the quiet time the second write retires unapplied.
   * - ``ring_host_group_codes_1``
     - Writes refused by one member at a time: the completion code is the most severe of the
       members' codes.
   * - ``ring_host_group_reset_*``
     - Controller reset under traffic, then group and unicast requests offered during reset and
       in the first cycle after it: no beat taken in reset, both offered in that cycle and
       completed without ``link_error``.
   * - ``ring_host_group_inject_1``
     - Safety-test injection armed for GWRITE to another mask (no corruption), for GWRITE to the
       request's mask and for GSYNC: one corrupted packet and one done pulse per arming.
   * - ``ring_host_group_reject_1``
     - A READ and an empty mask on the group channel fail with ``link_error`` and nothing is
       sent for them. A write to a mask of one member between them is preceded by its GSYNC,
       sent and applied by that member alone (3 GWRITE and 3 GSYNC in all).
   * - ``ring_host_group_unsent_1``
     - Requests that may not be sent meet a group window that is failing four writes. In the
       first run (timeout 1000 cycles) every STATUS is lost and node 3 loses power, while a write
       to node 3 alone, a READ, an empty mask and a READ wait behind the full window. In the
       second run (attempt limit 3, timeout 120 cycles) node 1 is powered down and every group
       packet into node 3 is corrupted. Once the first write has failed, a READ, a write to node
       1 alone, a READ and a write to all four are offered. In both runs the four writes and then
       the unsent requests complete with ``link_error`` in request order, checked on the opcode
       sequence of the group completions, and none of them is sent. The write to node 3 is taken
       no later than the last failed write completes. The next GSYNC skips the 4 ``seq`` values
       taken by the unsent requests, and the writes behind it complete without ``link_error``.
       One group link error pulse is given, for the attempt limit, and no power failure pulse.
   * - ``ring_host_group_first_take_1``
     - Domain 2 powered down through a controller reset, with a WRITE to it offered during the
       reset. Beat 0 must be taken in the second cycle after the reset, and a second WRITE
       offered to the idle builder one cycle after it is shown, as the host latency table
       gives for a free destination. Both fail with ``link_error``, and four WRITEs after the
       power returns complete without it.
   * - ``ring_host_group_single_1``
     - Each member in turn gets 25 group writes to a mask of that member alone, with unicast
       writes beside them, while GWRITE, GSYNC, STATUS and NACK are corrupted on 15% of the
       packets on the link into the member and on the return link. Then 40 writes mix masks of
       one, two and four members with the same rate on every link. Each member gets no GSYNC
       beyond the first of its own turn, no group packet comes back to the host, and every
       write is applied once.

``ring_host_group_reject_1`` takes a mask of one member as a valid group packet, as the
specification gives it (Host Group Rules in the interface specification).

To show that the order check of ``ring_host_group_unsent_1`` can fail, copies of the testbench
were run with deliberate errors in the expected order (a READ and the unsent write before it
swapped, and a READ moved ahead of the last failed write) and in the expected GSYNC ``seq``, and
each copy failed. The copies are not committed.


Requests before the First SYNC and the Quiet Time
-------------------------------------------------

The endpoint drops WRITE and READ until its first SYNC after reset, and GWRITE until its first
GSYNC, and the host holds the first SYNC and GSYNC after a power loss or a group failure for the
response timeout (interface specification, Endpoint Link Rules, Endpoint Group Rules, Host Rules
and Host Group Rules). The behavioral endpoint of ``tb_group_node`` and the reference of
``jlb_snet_ring_chk`` follow this rule. The stand-in host of ``tb_ring_group``, the hand-built
packets of ``ring_group_rules_1`` and ``ring_group_reset_*``, the harness of
``ring_group_proof_sim_*`` and the group proof all send SYNC or GSYNC first, and the cluster and
top-level testbenches reach the endpoints through the host.

``jlb_ep_link_chk`` asserts that no WRITE, READ or GWRITE is taken and no register write is
made before the first SYNC or GSYNC of its stream, and covers each of them arriving before it.
``jlb_snet_host_chk`` asserts that no SYNC or GSYNC header reaches ``host_ring_flit`` within
``response_timeout`` cycles of its event, and covers a SYNC held back by the quiet time and one
sent within 8 cycles of its end (``c_rx_write_unsynced``, ``c_rx_read_unsynced``,
``c_rx_gwrite_unsynced``, ``c_rx_gwrite_unsynced_seq0``, ``c_sync_held_by_quiet`` and
``c_sync_at_quiet_end``). ``ring_group_unsynced_1``, ``ring_group_g1_1`` and
``ring_host_group_g2_1`` each fail when the rule they test is taken out of a copy of the RTL.

Old Group Packet on the Ring
----------------------------

``tb_ring_g2`` builds the ring of ``tb_ring`` (the ring host, four nodes, four endpoint links and
the register models) and puts a link stage, ``tb_ring_hold``, on each of the five links. The stage
registers every word once and passes it through a queue. When armed, it takes the next packet
that matches an opcode and a node off the link, by the destination of a request or the source of
a response and, for a response, optionally by its group acknowledgement. The packet is either
kept or discarded. A kept packet is sent on at a packet boundary when the test releases it, and
the words behind it wait in the queue, as on a longer link. The old packet of finding G-2
(interface specification, Group Protocol Findings) is thereby held between RTL instances without
a hook in the RTL.

The case follows the trace of G-2 with a response timeout of 400 cycles. Member 1 alone takes
GSYNC 0 and GWRITE 1 to 13, so that the next group write to member 0 is preceded by GSYNC 14.
With ``+hold=status`` the STATUS of member 0 that reports 15 is kept on the return link, and with
``+hold=gsync`` GSYNC 14 is kept on the link into node 0. ``dom_pwr_on[0]`` then falls for at
least 80 cycles. The request behind the GSYNC and 14 more group writes to member 0 are offered
while it is off, so they fail without a send and take group ``seq`` 15 and 0 to 13. After power
returns, two writes to member 0 are offered. With ``+hold=status`` the first GSYNC to member 0 after
that is discarded on the link into node 0, so only its resend can count the member. The kept
packet is released ``+release`` cycles after the fall (360 by default), and one more write to
member 0 follows once every request has completed. The checks are listed below.

.. list-table:: Old group packet checks
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Pass condition
   * - Quiet time
     - The first GSYNC after the fall carries ``seq`` 14 and mask {0} and leaves the host no
       earlier than ``response_timeout`` cycles after the fall.
   * - Old acknowledgement
     - A STATUS of member 0 reporting 15 reaches the host after the release and before that
       GSYNC leaves.
   * - Delivery
     - The 15 writes offered while member 0 is off complete with ``link_error`` and are applied
       nowhere. Every other write completes with ``RESP_OK`` and is applied word by word exactly
       once, in request order, by each member of its mask and by no other endpoint.
   * - Resend
     - With ``+hold=status`` exactly one GSYNC is discarded and GSYNC 14 is sent again.
   * - Pulses and idle
     - No undeliverable, group link error, power failure or destination link error pulse, and
       ``host_sched_group_idle`` high at the end.

The tests are listed below.

.. list-table:: Old group packet tests
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Held packet and release
     - Measured
   * - ``ring_g2_status_1``
     - STATUS reporting 15, 361 cycles after the fall
     - GSYNC 14 404 cycles after the fall, sent twice
   * - ``ring_g2_status_2``
     - STATUS reporting 15, 121 cycles after the fall
     - GSYNC 14 404 cycles after the fall, sent twice
   * - ``ring_g2_gsync_1``
     - GSYNC 14, 361 cycles after the fall
     - GSYNC 14 404 cycles after the fall, sent once
   * - ``ring_g2_gsync_2``
     - GSYNC 14, 121 cycles after the fall
     - GSYNC 14 404 cycles after the fall, sent once

A hold longer than the response timeout is outside what the specification assumes of the ring,
and the case then fails as G-2 describes. This was run by hand, not listed, to show that the
checks see the fault. Released 501 cycles after the fall, after the first new GSYNC was
discarded, the old STATUS counted member 0, GSYNC 14 retired without a resend, and the two writes
behind it were dropped by the endpoint, which had no GSYNC since its reset, and failed with
``link_error`` after the attempt limit. Released 601 cycles after the fall, after the two writes
were applied, the old GSYNC set member 0 back to expecting 15, and the last write failed the same
way.

Domain Cluster Testbench
========================

Cluster Bench
-------------

The testbench ``tb_cluster`` connects the ring host ``jlb_snet_host`` and one ``jlb_domain``
(domain 0) in a ring. Channel 0 of the host is driven by the testbench and the other channels
are idle. A behavioral plant of 512 chains of up to 256 flops sits behind the clock-gate model,
so a flop updates at a rising edge only when ``dom_clk_en`` was high in the cycle before. The
isolation and reset responders answer ``dom_iso_req`` and ``dom_rst_req`` after three and four
cycles.

In a capture pulse every flop takes its functional value, given below for flop ``i`` of chain
``c`` with chain indices taken modulo 512. ``K[c][i]`` is set when ``(5c + 3i) mod 7`` is zero.
The model applies the same function twice per pattern in LOC and once in LOS.

``f'[c][i] = f[c][i] ^ (f[c+1][i] & ~f[c+3][i]) ^ f[c+2][i-1] ^ K[c][i]`` (with
``f[c+2][-1] = 0``)

A case can force one flop to a constant, either always (the flop and the chain behind it are
stuck) or in capture only (a functional fault). Chains marked X-prone drive random data at scan
out and are statically masked. Plant flops start from random values, so an unload of shift
phase 0 that reached the MISR would change the signature.

The driver writes ``EP_CFG0`` to ``EP_CFG2`` and the static mask, pushes up to two seeds and two
goldens, and starts the session with a new tag. It then keeps both buffers full from the counts
in tagged STATUS words, with one 5-word WRITE when a seed and a golden are both due, and reads
``EP_STATUS`` when no STATUS has arrived for 3,000 cycles. After ENDED it checks the verdict,
``in_function``, the fail count and overflow flag, ``EP_COUNTS0`` and ``EP_COUNTS1``, every fail
FIFO entry in order (removing each by index), the empty FIFO, ``EP_SIGNATURE0`` and
``EP_SIGNATURE1`` and the idle lines. Every completion must have ``RESP_OK`` and no link error.
A tagged status word must show the verdict NONE in every state but ENDED, and between sessions
``dom_clk_en`` must be high and ``dom_scan_en`` low. The STATUS that reports ENDED must reach the
host within 300 cycles of the fall of ``dom_iso_ack`` at the release, without a READ.

A scan monitor (``tb_cluster_scan_monitor.sv``) follows ``dom_clk_en`` and ``dom_scan_en``
cycle by cycle in both launch modes. In LOC it checks shift pulses exactly ``D`` cycles apart
with scan enable high, scan enable low for the ``S`` settle cycles, exactly two capture pulses at
``D + S`` and ``D + S + 1`` cycles after the last shift pulse, and scan enable high for the ``S``
cycles after capture. In LOS it checks the shift pulses ``D`` cycles apart, the launch as the
last shift pulse of its phase with no divider cycles after it, a single capture pulse in the next
cycle as the only cycle of the pattern with scan enable low, and the ``S`` trailing settle
cycles, with waits only after them. In both modes it checks the lead-in, the session length
from the accepted START to the last busy cycle against the specification's formula when no wait
occurred, each seed pop inside its window, ``(P+1)*L`` shift pulses in all, shifting only while
the domain is isolated, and the outside-test values from the second cycle after the abort line
rises. It also checks that isolation is never released before a completed reset and that
``dom_clk_en`` is high during the reset. It prints the session length and the pattern times of
every session (``SESSION_TIME`` and ``PATTERN_TIME`` lines).

In every session of every cluster test the bench also reports a change of ``dom_scan_in`` that
shows in a cycle without both ``dom_clk_en`` and ``dom_scan_en`` high. The cycle after a cluster
reset is left out, because the reset clears the scan inputs.

Cases are written by ``dv/tb/cluster/gen.sh`` through ``gen_cases.py``, which runs the model and
writes one hex file per test with the sessions, seeds, goldens and the expected results.

The cluster file list holds no checker. ``make coverage`` adds the checkers of the endpoint,
the datapath, the isolation controller and the common blocks to the cluster build, and in
``make test`` they run in the top-level tests. The datapath checkers and the launch rule checks
of the endpoint and domain checkers are listed below.

.. list-table:: Datapath checkers
   :header-rows: 1
   :widths: 28 72

   * - Checker
     - Properties
   * - ``jlb_seq_chk``
     - Pattern time of the session's mode between phases without a wait, ``L*D + 2 + 2*S`` in
       LOC and ``(L-1)*D + 2 + S`` in LOS. No clock-enable pulse while waiting. In LOC with
       ``S`` above 0, scan enable changes only with clock enable low. Outside-test values while
       not busy, and in the cycle after an abort in both modes. PRPG loads only at reseed
       points with a seed present, and ``ceil(P/R)`` loads per completed session. PRPG steps
       and unload slots fall on shift pulses. In LOS a capture pulse in the cycle after every
       launch (``a_los_capture_after_launch``) and never without one
       (``a_los_capture_follows_launch``), scan enable low only in the capture cycle and after
       the last unload (``a_los_scan_en_low_at_capture``), and a wait only right after the
       trailing settle (``a_los_wait_after_settle``). No PRPG step or load, seed pop, or mask
       hold or load in a cycle with ``ep_seq_abort`` high (``a_no_generator_control_at_abort``).
   * - ``jlb_prpg_chk``
     - Load and step never in one cycle. The state holds without either.
   * - ``jlb_cmp_chk``
     - MISR updates only in the slot of an unload pulse and never after abort. The snapshot is
       never overwritten before its compare. Golden pops only with a golden and a snapshot.
       The fail log is never pushed when full. Idle only with no compare pending.
   * - ``jlb_cmp_fail_fifo_chk``
     - Count within depth and equal to the index distance, no pop when empty, empty after
       START.
   * - ``jlb_dp_chk``
     - At a window end at most one older window waits for its compare, and it is compared in
       time. The chain capture assertions of this and the other checkers are listed in
       `Chain Checkers`_. ``dom_scan_in`` changes only in a shift pulse cycle, with
       ``dom_clk_en`` and ``dom_scan_en`` high (``a_scan_in_at_shift_pulse``).
   * - ``jlb_ep_regs_chk``
     - A START refused for the launch rule gives no start pulse, ``RESP_SCAN_EN`` only for such
       a START when no earlier refusal applies, and ``EP_CFG0`` stable during a session
   * - ``jlb_domain_chk``
     - On a domain without a one-cycle scan enable the sequencer never starts in LOS or with
       a settle of 0

Group Sessions in the Cluster
-----------------------------

With ``+group`` the driver sends the configuration, the mask or setup block, the seeds and
goldens, START and GO as GWRITEs to the member mask (``+group_mask``, default ``0011``). A
stand-in for the host's group channel places them on the link into the domain between the host's
packets, keeps a group window of four with GSYNC first, resends on NACK and after 600 cycles, and
consumes the group packets that return past node 0, which is never the highest member. A share
of the group packets can leave with a corrupted CRC (``+group_corrupt``, percent). Fail FIFO
reads and removals, status polls and the code checks stay on channel 0 of the host. The group
setup of a session waits for every request of channel 0 to complete, because the two streams
are not ordered.

After the group START the driver waits for a STATUS that shows WAIT_GO, which must reach the
host within 2,000 cycles without a READ. It checks that no shift pulse and no memory test cycle
has happened, waits a random 0 to ``+go_delay`` cycles (default 100) while checking that the
domain stays isolated and unclocked by the sequencer, and sends GO. Every other check of the
session, and the expected values from the model, are those of the same case without ``+group``.
With ``+group_cut=N`` the controller reset is applied at shift pulse ``N`` of the first session,
the stand-in restarts with a GSYNC whose header is on the link in the first cycle after the
reset, and the session then runs again from its start.

Cluster Tests
-------------

Every test runs several sessions back to back on the same domain. The tests are listed below.

.. list-table:: Domain cluster tests
   :header-rows: 1
   :widths: 20 32 28 20

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``cluster_model_checks``
     - `Model Checks`_
     - Fixed and random vectors
     - Independent loops in the test
   * - ``cluster_timing_l1``, ``_l2``, ``_l31``, ``_l32``, ``_l256``
     - LOC pattern time exactly ``L*D + 2 + 2*S``, never above ``L*D + 6``, reseed with no lost
       cycle, signatures
     - ``L`` as named, every ``D`` from 1 to 8 and ``S`` from 0 to 2, seeds and goldens loaded
       before START so that no wait is allowed
     - Scan monitor, model goldens
   * - ``cluster_reseed``
     - Reseed every pattern and every ``R``, credit loop, zero mask seed
     - ``R`` of 1, 3 and 7, up to 16 patterns
     - Model goldens, counts
   * - ``cluster_windows``
     - Short last window and a boundary on the last pattern in both modes, ``W > P``, maximum
       ``W`` and ``R``
     - ``P = 7`` and ``6`` with ``W = 3``, ``W = 100`` and ``65535``
     - Model goldens, ``EP_SIGNATURE0`` and ``1``
   * - ``cluster_single``
     - ``P = 1`` with ``W`` and ``R`` of 1 and above ``P``
     - ``L`` of 1, 2, 32 and 256
     - Model goldens, pulse count
   * - ``cluster_masking``
     - Static mask removes X-prone chains, dynamic mask
     - 12 to 100 chains driving random data
     - Model goldens
   * - ``cluster_fault_fail``
     - FAIL verdict and the fail FIFO equal to the first failing windows, then a clean session
     - Stuck flops and a capture-only fault, windows of 1 and 2, both modes
     - Model fail log
   * - ``cluster_fault_overflow``
     - Overflow after eight logged windows, no gap in the log, overflow flag, and a log left in
       the FIFO is gone after the next START
     - 9 to 12 failing windows, and a capture-only fault failing windows with gaps
     - Model fail log
   * - ``cluster_fault_drain``
     - Fail FIFO drained while the session runs. Every failing window is logged in order when
       the drain keeps up, and a gap-free prefix of at least eight entries with overflow when
       it does not.
     - Removal every 10, 40 and 400 cycles against 12 to 24 failing windows
     - Model list of every failing window
   * - ``cluster_late_seed``
     - A withheld seed or golden entry stalls the domain with every clock enable low, and the
       signature and window verdicts are unchanged.
     - Seed withheld for one reseed interval plus 60 to 400 cycles, golden entry withheld for
       three windows plus 60 to 300 cycles
     - Scan monitor, model goldens
   * - ``cluster_abort``
     - Abort stops shifting within eight cycles, verdict ABORT, the domain returns through
       reset, and the next session starts clean (signature, masks, fail FIFO numbered from 0)
     - Abort raised in shift phases 0, 2 and 6, one with logged failures, each followed by a
       normal session
     - Scan monitor, model goldens and fail log
   * - ``cluster_abort_states``
     - Verdict ABORT and the domain back in function for an abort in every session and
       sequencer state
     - 52 sessions, each aborted 0 to 51 cycles after the isolation acknowledge
     - Scan monitor, verdicts
   * - ``cluster_abort_scan_in``, ``cluster_scan_en_slow_abort``
     - ``dom_scan_in`` keeps the value of the cycle in which the sequencer first sees the abort
       to the end of the session, and the abort met a shift pulse of the aimed phase
     - Three LOC sessions at ``D = 1``: ``P = 3``, ``L = 100``, ``S = W = R = 1`` aborted after
       20 pulses of shift phase 1, the same settings run to the end, and ``P = 4``, ``L = 64``,
       ``S = 2``, ``W = 2`` in reset mode, ``R = 2`` aborted after 40 pulses of phase 3. In
       ``tb_cluster`` and in ``tb_cluster_scan_en_slow``.
     - Scan monitor, verdicts, model goldens
   * - ``cluster_codes``
     - The completion code of a third seed WRITE to a full buffer is OVERFLOW, and of a CFG0
       WRITE during a session BUSY, then a normal session passes
     - Seed pushes and a configuration write during a session
     - Completion codes, model goldens
   * - ``cluster_random0`` to ``3``
     - Mixed configurations
     - Random ``P``, ``L``, ``D``, ``S``, ``W``, ``R``, modes and masks
     - Model goldens, scan monitor
   * - ``cluster_mem_pass``
     - MEMORY sessions with March C- on four memories of different geometries and read
       latencies pass
     - Two sessions with different memory and background enables
     - Memory model
   * - ``cluster_mem_stuck``
     - A stuck bit fails the session with the model's fail records, a session with every
       background overflows the fail log, and a session passes once the fault is removed
     - Stuck-at 1 at one address of memory 1, with two and with four backgrounds
     - Memory model, fail log
   * - ``cluster_mem_abort``
     - An abort ends a MEMORY session with ABORT, test enable falls within the abort latency,
       and the next session passes
     - Abort 500 test cycles into a session on a 4,096-word memory
     - Verdicts, memory bus
   * - ``cluster_mem_refusals``
     - A START of an unknown kind, with an empty memory or background enable, or with an
       invalid March element inside the element count is refused, an invalid element past the
       count is ignored, and the LOGIC limits do not apply to MEMORY and REPAIR
     - Directed STARTs, then a passing memory session and repair
     - Completion codes
   * - ``cluster_repair_pass``, ``cluster_repair_broken``
     - A repair image loads chains of 37 and 512 stages with one update each and sets
       ``dom_repair_done``. A cut chain, and a chain one stage longer than the image, get no
       update and leave ``dom_repair_done`` low.
     - Random images
     - Repair chain model, update count
   * - ``cluster_mem_reset``
     - A controller reset in mid-memory session holds the memory outputs to the first edge and
       clears them from the second, and keeps ``dom_repair_done``
     - Repair of a 32-stage chain, then ``rst_n`` 300 test cycles into a session on a
       2,048-word memory
     - Memory and repair outputs
   * - ``cluster_group_single``, ``_reseed``, ``_windows``, ``_timing_l32``, ``_late_seed``,
       ``_fault_fail``, ``_fault_drain``, ``_random0``, ``_random1``, ``_all_members``
     - The cases of the same names as group sessions, with WAIT_GO and GO. A member flag set by
       the group configuration lets the group pushes through, and a BUSY write of its own
       channel leaves it set (``_codes``).
     - As the cases named, over the group stream. Corrupted group packets in ``_fault_drain``
       (5%), ``_random0`` (10%) and ``_random1`` (15%, GO delayed up to 400 cycles). Mask
       ``1111`` in ``_all_members``.
     - Model goldens, scan monitor, `Group Sessions in the Cluster`_
   * - ``cluster_group_abort``, ``_abort_states``, ``_codes``
     - Abort in every session state, including WAIT_GO and GO arriving after the abort, and the
       completion codes, in group sessions
     - As ``cluster_abort``, ``cluster_abort_states`` and ``cluster_codes``
     - Scan monitor, verdicts, codes
   * - ``cluster_group_mem_pass``, ``_mem_stuck``, ``_mem_abort``
     - MEMORY sessions wait in WAIT_GO and start the March engine only after GO
     - As ``cluster_mem_pass``, ``cluster_mem_stuck`` and ``cluster_mem_abort``, setup block
       and START over the group stream
     - Memory model, fail log
   * - ``cluster_group_rules``
     - Group pushes after reset, after an own configuration write and after ENDED are
       acknowledged with ``RESP_OK`` and not applied, and applied after a group configuration
       write. A GWRITE to a mask without node 0, sent with the seq that node 0 expects, is not
       applied. GO in IDLE and in ISOLATE is ignored, an abort in WAIT_GO ends with ABORT and no
       shift pulse, a REPAIR START from a GWRITE is refused, and a full group session started
       by a GO from channel 0 uses three seeds and three goldens.
     - Directed, ``EP_BUFFERS``, ``EP_STATUS`` and ``EP_CFG1`` read on channel 0
     - Buffer counts, states, STATUS codes
   * - ``cluster_group_abort_start``
     - With the abort line high, a START from a WRITE is answered ``RESP_REFUSED`` and a START
       from a GWRITE ``RESP_OK``. Neither starts a session, the state and tag stay as before,
       the buffers are empty and no isolation or reset is requested. Once the line is low, a
       group START runs a full session with three seeds, three goldens and shift cycles.
     - A member with its group configuration and two seed entries, then the line raised and
       both STARTs sent. The first STATUS code after the GWRITE START must be ``RESP_OK``,
       while the one before it carries the WRITE's refusal.
     - Completion and STATUS codes, ``EP_STATUS``, ``EP_BUFFERS``, ``dom_iso_req``,
       ``dom_rst_req`` and ``dom_scan_en``
   * - ``cluster_group_reset_1``, ``_2``
     - Controller reset in mid-session, GSYNC header in the first cycle after it, then the whole
       session again with the model's results
     - ``random1`` cut at shift pulse 60, ``reseed`` cut at pulse 200 with 10% corrupted group
       packets
     - Model goldens, scan monitor
   * - ``cluster_los_timing_l1``, ``_l2``, ``_l31``, ``_l32``, ``_l256``,
       ``cluster_group_los_timing_l32``
     - LOS pattern time exactly ``(L-1)*D + 2 + S`` and session length by the specification's
       formula, signatures
     - ``L`` as named, every ``D`` from 1 to 8 and ``S`` from 0 to 2, seeds and goldens loaded
       before START
     - Scan monitor, model goldens
   * - ``cluster_los_reseed``, ``cluster_group_los_reseed``
     - Reseed every pattern with no lost cycle at ``S`` of 0, exact pattern time
     - ``R`` of 1 at ``L`` of 8 and 32, ``D`` of 1, 2 and 4 and ``S`` of 0 to 2, then
       sessions with ``R`` of 3 and 7
     - Scan monitor, model goldens, counts
   * - ``cluster_los_late_seed``
     - A withheld seed or golden entry makes a wait after the trailing settle only, with the
       signatures unchanged
     - Seven sessions at ``L`` of 1 to 32 and ``S`` of 0 to 2
     - Scan monitor, model goldens
   * - ``cluster_los_abort``, ``cluster_group_los_abort``
     - An abort seen in the launch cycle or in the capture cycle gives the outside-test
       values in the next cycle, ABORT, reset and release, and the next session is clean
     - Aborts placed on the launch and on the capture cycle in LOS at ``D`` of 1 and 2 and
       ``S`` of 0 to 2, and on the launch and capture pulses in LOC
     - Scan monitor, verdicts
   * - ``cluster_los_abort_states``
     - ABORT and the domain back in function for an abort in every sequencer state of a LOS
       session
     - 80 sessions, aborted 0 to 39 cycles after the isolation acknowledge, at ``S`` of 0 and
       2
     - Scan monitor, verdicts
   * - ``cluster_los_windows``
     - Windows of one pattern at ``L`` of 1 and 2, a window ending on the last pattern, and
       fail logs
     - Eleven sessions with ``W`` of 1, 3 and 100, three of them failing
     - Model goldens and fail log
   * - ``cluster_los_fault``
     - Fail FIFO overflow and draining while the session runs in LOS
     - Failing sessions at ``L`` of 8, 31 and 64, then a clean session
     - Model fail log
   * - ``cluster_los_loc``
     - LOC, LOS and LOC again on one domain, each session in the mode of its START
     - Ten sessions alternating the modes at ``D`` of 1 to 3 and ``S`` of 0 to 2, one failing
       pair
     - Scan monitor, model goldens
   * - ``cluster_los_codes``
     - An ``EP_CFG0`` write that changes the mode during a session is answered
       ``RESP_BUSY``, and the session runs on in its mode
     - Mode changes written at shift pulse 23 of one session and 85 of two others
     - Completion codes, scan monitor, model goldens
   * - ``cluster_los_single``
     - ``P = 1`` in LOS
     - ``L`` of 1, 2, 32 and 256
     - Model goldens, pulse count
   * - ``cluster_los_random0``, ``_random1``
     - Mixed LOS and LOC configurations
     - Random ``P``, ``L``, ``D``, ``S``, ``W``, ``R``, modes and masks
     - Model goldens, scan monitor
   * - ``cluster_group_los_reset_1``, ``_2``
     - Controller reset in mid LOS group session, GSYNC in the first cycle after it, then the
       session again
     - ``los_reseed`` cut at shift pulse 150, ``los_windows`` cut at pulse 20 with 10%
       corrupted group packets
     - Model goldens, scan monitor
   * - ``cluster_scan_en_slow``
     - On a domain built with ``ScanEnOneCycle`` 0, LOS and LOC ``S = 0`` STARTs are refused
       with ``RESP_SCAN_EN`` and change nothing, under the abort line and with ``P = 0`` the
       code is ``RESP_REFUSED``, and LOC with ``S`` of 1 and 2 runs and passes
     - ``tb_cluster_scan_en_slow``, directed STARTs between passing sessions
     - Completion and STATUS codes, state, model goldens
   * - ``cluster_scan_en_slow_group``
     - The same for a START from a GWRITE
     - ``tb_cluster_scan_en_slow`` with ``+group``
     - STATUS codes, state

Pattern Time
------------

The pattern time is measured by the scan monitor as the number of cycles between the first shift
pulses of consecutive shift phases, taken from ``dom_clk_en`` and ``dom_scan_en`` at the domain
ports. In the timing tests every seed and golden entry is written before START, so no wait is
allowed and every LOC pattern of every session must take exactly ``L*D + 2 + 2*S`` cycles. Every
measured pattern did, the minimum and maximum of each session being equal, and none exceeded the
target of ``L*D + 6``. The results are given in the table below, where ``L`` names the test
(``cluster_timing_l1`` to ``cluster_timing_l256``).

.. table:: Pattern time in cycles (make test, cluster_timing_l<L>)

   ===  =  ====  ====  ====  ====  ====  ====  ====  ====
     L  S   D=1   D=2   D=3   D=4   D=5   D=6   D=7   D=8
   ===  =  ====  ====  ====  ====  ====  ====  ====  ====
     1  0     3     4     5     6     7     8     9    10
     1  1     5     6     7     8     9    10    11    12
     1  2     7     8     9    10    11    12    13    14
     2  0     4     6     8    10    12    14    16    18
     2  1     6     8    10    12    14    16    18    20
     2  2     8    10    12    14    16    18    20    22
    31  0    33    64    95   126   157   188   219   250
    31  1    35    66    97   128   159   190   221   252
    31  2    37    68    99   130   161   192   223   254
    32  0    34    66    98   130   162   194   226   258
    32  1    36    68   100   132   164   196   228   260
    32  2    38    70   102   134   166   198   230   262
   256  0   258   514   770  1026  1282  1538  1794  2050
   256  1   260   516   772  1028  1284  1540  1796  2052
   256  2   262   518   774  1030  1286  1542  1798  2054
   ===  =  ====  ====  ====  ====  ====  ====  ====  ====

In ``cluster_late_seed`` a withheld seed stretched the pattern before the reseed point to between
154 and 303 cycles while the clock enables stayed low, and a withheld golden entry stretched a
window boundary to between 235 and 367 cycles. The signatures and window verdicts equalled the
model in both cases.

The LOS timing tests measure the same way, and every pattern of every session took exactly
``(L-1)*D + 2 + S`` cycles, at most ``L*D + 6``. The session length from the cycle of the
accepted START to the last busy cycle equalled ``2 + max(S,1) + P*((L-1)*D + 2 + S) + (L-1)*D +
S`` in all 120 sessions. The results are given in the table below (``cluster_los_timing_l1`` to
``cluster_los_timing_l256``). ``cluster_group_los_timing_l32`` gave the same 24 figures of
``L = 32`` in group sessions.

.. table:: LOS pattern time in cycles (make test, cluster_los_timing_l<L>)

   ===  =  ====  ====  ====  ====  ====  ====  ====  ====
     L  S   D=1   D=2   D=3   D=4   D=5   D=6   D=7   D=8
   ===  =  ====  ====  ====  ====  ====  ====  ====  ====
     1  0     2     2     2     2     2     2     2     2
     1  1     3     3     3     3     3     3     3     3
     1  2     4     4     4     4     4     4     4     4
     2  0     3     4     5     6     7     8     9    10
     2  1     4     5     6     7     8     9    10    11
     2  2     5     6     7     8     9    10    11    12
    31  0    32    62    92   122   152   182   212   242
    31  1    33    63    93   123   153   183   213   243
    31  2    34    64    94   124   154   184   214   244
    32  0    33    64    95   126   157   188   219   250
    32  1    34    65    96   127   158   189   220   251
    32  2    35    66    97   128   159   190   221   252
   256  0   257   512   767  1022  1277  1532  1787  2042
   256  1   258   513   768  1023  1278  1533  1788  2043
   256  2   259   514   769  1024  1279  1534  1789  2044
   ===  =  ====  ====  ====  ====  ====  ====  ====  ====

In ``cluster_los_late_seed`` the longest pattern of each of the seven sessions took 120 to 291
cycles, every wait coming after the trailing settle, and the signatures and window verdicts
equalled the model.

Top-Level Testbench
===================

Top Bench
---------

The top-level testbench ``tb_top`` contains ``jlb_top`` and models of everything around it. Each
of the four domains has a latch-based clock gate driven by ``dom_clk_en``, an isolation and reset
responder, a functional traffic model and a plant. The plant is the synthesized netlist of
``jlb_plant`` (``dv/plant``), evaluated from its gate table at every rising edge of the gated
clock while the domain is isolated, or a behavioral chain model for chains longer than 8. With a
transition fault the gate-table plant applies the delay rule of the interface specification
(Transition Faults) at every active edge, and a case can set its flop state before a session
(`Transition Fault Plant`_). The models are listed below.

The device and these models are held by one harness module, ``jlb_tb_device``, which the
secrecy and gate-level benches share with ``tb_top``. The ports of ``jlb_top`` other than clocks
and resets are listed once, in ``jlb_tb_device_ports.svh``, and every bench connects the device
to them by name. A new port is therefore added to that list and driven or read by a model of the
harness, and the models of each domain are placed in one generate loop (``gen_domain``). The
harness parameter ``Twin`` adds a second ``jlb_top`` on the same inputs with a key of its own,
for the secrecy bench. The gate-level file list defines ``JLB_GATE_LEVEL``, and the harness then
holds the netlist wrapper in place of ``jlb_top`` (`Group Cases on the Netlist`_). Tests reach the device and the models through
the harness instance ``u_device``.
Each domain of the harness also holds a memory domain model with its collars and repair chain
(`Collar Models`_), and the AXI memory holds the fuse shadow with its valid output.
``tb_top_boot`` is ``tb_top`` with the ``jlb_top`` parameters ``RepairBaseReset`` and
``RepairAutoReset`` set, for the boot repair cases.

.. list-table:: Testbench models
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Behavior and checks
   * - APB driver
     - Blocking read and write tasks. A transfer that gets no PREADY in 1,000 cycles is counted as
       an error.
   * - AXI memory
     - 1 MB of 64-bit words loaded from the case image. Each burst waits a random latency between
       the case's minimum and maximum (0 to 30 cycles unless set, 100 in the stall test), ARREADY
       is high in 70% of cycles and RVALID is offered in 80%. RVALID and the data are held until
       RREADY. An address range can answer SLVERR. Every beat outside the tables of the running
       program is an error, as are ARID, ARSIZE or ARBURST other than 0, 3 and INCR, ARLEN above
       15, a burst that crosses 4 KB and AR fields that change before ARREADY. The memory keeps
       running through ``rst_n``. A case can limit the bursts outstanding (ARREADY held low at
       the limit), pause the read data once inside a burst when the limit is reached, and hold
       the bursts of one address range at the head of the queue for a number of cycles,
       released early by a read of a second range. The memory counts the beats still owed when
       ``rst_n`` falls, with the burst of an address presented at that moment, and checks the
       read port rule of the interface specification (Memory Reads after rst_n) in every test.
       While ``rst_n`` is low only the address presented before the reset may stay on ARVALID,
       and RREADY must be high while any beat is owed. After the release a read address
       accepted before every owed beat has arrived is an error, and so is RREADY low from the
       fourth edge after the release while any is owed.
   * - Isolation and reset responder
     - Follows ``iso_req`` and ``rst_req`` after a delay of 2 to 5 and 4 to 10 cycles, different
       per domain. ``rst_ack`` can be held low. It flags ``rst_req`` raised while the domain is not
       isolated, and ``iso_req`` released before a complete reset handshake.
   * - Traffic
     - A producer and consumer counter pattern on the gated clock, paused while the domain is
       isolated and restarted by a completed domain reset. Every consumed word must follow the
       previous one.
   * - Fault collector
     - Records every ``fc_event_valid`` with domain and verdict, and whether ``fc_alarm`` was
       ever high.
   * - Domain monitor
     - Finds each pattern boundary from ``dom_clk_en`` and ``dom_scan_en`` (the second capture
       pulse after a shift pulse) and adds every cycle between two boundaries above
       ``L*D + 2 + 2S`` to the stall count. A shorter interval is an error. It knows the LOC
       sequence only, so its pattern and stall figures have no meaning in LOS sessions, which
       the LOS monitor checks instead (`LOS Checks`_).
   * - OTP and TRNG
     - In a case with an unlock table the key and the TRNG words come from that table, and a
       new word is offered whenever ``trng_ready`` is high. Elsewhere the key and the words are
       random. Every word taken is recorded, so a challenge can be traced to the TRNG.
   * - JTAG driver
     - Drives TMS and TDI on the falling edge of the 50 MHz ``tck`` and samples TDO on the
       rising edge, with tasks for a TAP reset, an instruction scan and a data register scan.
       ``jtag_tms`` is held high outside a scan. Responses are taken from the case's unlock
       table, which the generator fills from the PRESENT-80 model.
   * - Ring probes
     - Hierarchical references to the five ring links: ``u_host.host_ring_flit`` (host to
       node 0) and ``ring_out_flit`` of ``g_domain[k].u_domain.u_node`` (node k onwards, node 3
       to the host). They count the words on each link, the START and ``EP_ID`` read headers on
       the host link, and the status polls. A fault injector forces ``u_host.ring_host_flit``
       for one cycle to invert one bit of a STATUS payload.
   * - Request channel probes
     - Hierarchical references to the host's ports of the four domain channels
       (``chan_host_req_*``, ``host_chan_req_ready`` and ``host_chan_cpl_valid`` of ``u_host``).
       Requests are matched with their completions in order. In the cases that enable them, the
       probes flag a status poll offered while another one of the domain is outstanding, a START
       sent before the preload of the session (two entries, or the whole table when it is
       shorter) has been pushed, and a READ of ``EP_FAIL_HEAD`` to a domain whose sessions all
       pass.
   * - In-run monitor
     - Concurrent assertions, enabled by the trigger cases, that a domain's ``dom_iso_req``
       falls only after a reset handshake (request up, acknowledge up, request down,
       acknowledge down) since it rose, that a domain not under test keeps ``dom_clk_en`` high,
       is not isolated, has no traffic error and consumes a traffic word at least every 8
       cycles, and, in the in-run cases, that every fault collector event is a PASS of the
       domain under test.
   * - Budget monitor
     - Adds the descriptor weight of every domain with ``dom_iso_req`` high and flags a sum
       above ``BUDGET``. An isolated domain always holds its weight, so the sum is a lower
       bound of the admitted weight.

Most runs start a key-off program. The testbench writes ``INT_ENABLE.PROG_END``, ``BUDGET``,
``ATTEMPT_LIMIT`` and the timeouts when the case sets them, ``BASE_KEY_OFF`` and
``TRIG_EN.KEY_OFF``, then raises ``key_off`` for eight cycles. A case can start its program from
software instead, with ``BASE_SW``, ``TRIG_EN.SW`` and a write of ``CTRL.SW_START``. The trigger
cases place several programs in one image, write every base register (an unmapped address for a
trigger without a program), ``TIMER_PERIOD`` and their own ``TRIG_EN``, and drive ``key_on``,
``key_off``, the software start and the timer as their row states. The timer expiry is placed
at the ports from the ``TRIG_EN`` write that enables it. The testbench polls ``STATUS.BUSY``
until the program has ended. Stimulus threads (aborts, power loss, error injection, JTAG) run
beside the poll and share the APB driver through a semaphore.

Test Programs
-------------

The generator ``dv/model/top_gen.py``, run by ``dv/tb/top/gen.sh``, synthesizes the plant with
a chain length of 8, writes its gate table, and writes one memory image, one settings file and
one expectation file per case. Scan-in bits and signatures come from the reference model, and
plant responses from kyupy logic simulation of the netlist (two capture cycles from each loaded
state in LOC, one in LOS). The goldens are the model's fault-free signatures. Seeds are random
with a fixed seed of the generator, and every session uses its own seed, golden and mask tables
unless the case shares them. The X-prone chains are masked in the static mask of every session except where
stated.

A stuck-at fault is a netlist net held at 0 or 1. kyupy simulates the capture cycles with the
fault, and the model turns the responses into the expected signatures, verdict and fail log.
The testbench holds the same net, named in the settings file by its netlist name and gate table
number, from the rising ``iso_req`` of the session. Faults are sampled among gate outputs that
leave a shift cycle unchanged, so kyupy's verdict covers the whole session.

The expectation file also gives the program result. Sessions that the specification ends early take
their verdict from it (ABORT for a program abort, ERROR for a link error or a power loss), and a
descriptor that is never admitted gives no report. A descriptor with a zero pattern count has no
seed or golden table, and the generator sets its verdict without running the model. Groups of
cases are drawn from random generators of their own, so adding a case does not change the
others. The trigger cases are written by ``dv/model/top_gen_triggers.py``, called from
``top_gen.py``, with their own random generator.

The diagnosis case draws its faults from the sample of ``top_faults300``. Every sampled fault is
simulated in a session of 16 patterns with one-pattern windows in reset mode, and sorted by its
number of failing windows. The case takes 8 faults that fail one window, 6 that fail every
window (all the sample holds), 14 that fail nine to fifteen and 12 that fail two to eight, one
session each, in a shuffled order on domains 0 to 3 in turn. ``BUDGET`` 1 lets one session run at a time. Besides the
usual files the case has a table of every failing window of every session. Cases that unlock
over JTAG get an unlock table with the device key, 64 TRNG words and the model's ciphertext of
each word.

For per-pattern X-masking, the generator searches random mask seeds until the mask expander,
stepped over the L unload pulses from that seed, masks the chosen X-prone chain in every pulse.
The mask seed of table entry e applies to the unload of pattern e*R onward, so the seed is placed
in the entry of the pattern whose capture the testbench fills with random data.

Top-Level Tests
---------------

The tests are listed below and run in ``make test``. Each one checks, besides its own subject, the verdict of every
session against the model in order per domain, ``STATUS.PROG_RESULT``, the ``PROG_END``
interrupt and its clearing, ``fc_alarm`` and ``ALARM_STATUS.PROGRAM`` (set exactly when a
session did not pass), ``VERDICTn`` of the reported domain after every session report (verdict
and session count against the reports since the last reset), the fail log, every memory,
responder and traffic check, and that a domain without a session kept ``dom_clk_en`` high, was
never isolated and carried traffic throughout. In every case ``dom_scan_in`` of each domain must
change only at an edge that starts a shift pulse cycle, with ``dom_clk_en`` and ``dom_scan_en``
high. A change to zero within 8 cycles of ``por_n``, ``rst_n`` or the domain's ``dom_pwr_on``
low is allowed, because the reset clears the scan inputs.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 16 28 32 24

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_plant_check``
     - Gate table evaluation equals kyupy, fault-free and with one stuck-at fault, and with a
       transition fault equals the model in both launch modes
     - Four random states shifted in with divider 2, captured and unloaded, then 7 transition
       runs of 4 patterns (LOS at three ``D`` and ``S`` settings, LOC at four, both
       directions), each from the model's plant state, no design under test
     - Every unloaded bit against kyupy or the model, and each run's fault changes a chain
   * - ``top_keyoff_one``
     - Key-off program on one domain, untested domains undisturbed
     - Domain 0, P = 8, L = 8, S = 1, W = 4 cumulative, R = 2, random mask seeds
     - Verdict PASS, traffic and clock checks
   * - ``top_keyoff_all``
     - Four sessions at once, every window of a fault-free plant passes
     - One session per domain, P = 6 to 12, D = 1 or 2, S = 0 to 2, W = 3 in both window
       modes, R = 1 to 4
     - Four PASS verdicts
   * - ``top_xprone``
     - An unmasked X-prone chain fails and the masked one matches
     - Two sessions on domain 1 with the same seeds, the first with chains 30, 142, 326 and 478
       unmasked
     - FAIL then PASS, the fail log holds window 0 of the first
   * - ``top_fault_one``
     - One stuck-at fault gives the model's verdict and fail log
     - Domain 2, P = 8, W = 1 in reset mode, one sampled fault the model detects, then the same
       session fault-free
     - FAIL with the model's failing windows, last patterns and signatures, then PASS
   * - ``top_faults300``
     - Verdicts agree with kyupy for 300 sampled faults
     - 300 sessions spread over the four domains, P = 16, W = 16, R = 4, one fault each
     - At least 99% agreement, every disagreement printed, no pattern waits more than 1,000
       cycles
   * - ``top_credit_stall``
     - Seed credits keep up while fail drains run on every domain
     - The first 48 sessions of the fault run (most of them failing), over the four domains
     - At least 99% agreement, no pattern waits more than 1,000 cycles
   * - ``top_back_to_back``
     - Two sessions back to back on one domain
     - Domain 3, P = 5, W = 2, R = 2, twice with new tables
     - Two PASS verdicts
   * - ``top_short_tables``
     - Tables shorter than two entries are read exactly
     - P = 1 with W = 8 and R = 255, P = 5 with W = 8 and R = 255, P = 1 with W = R = 1, P = 3
       with W = 255 and R = 4
     - Four PASS verdicts, no read outside a table
   * - ``top_slverr_seed``
     - A table read error ends the session with ERROR and the next session runs
     - SLVERR on the seed table of the first of two sessions on domain 0
     - ERROR then PASS, domain back in function
   * - ``top_crc_inject``
     - An injected CRC error on a request is retried without a link error
     - ``INJECT`` armed for a WRITE to domain 1 once it is isolated, ``STATUS_TIMEOUT`` of 64
     - PASS, ``INJECT.ARM`` cleared, ``LINK_ERRORS`` zero
   * - ``top_rst_stuck``
     - A reset handshake that never completes ends the session
     - ``rst_ack`` of domain 0 held low, ``HS_TIMEOUT`` of 16
     - ERROR, alarm, the domain stays isolated
   * - ``top_rst_mid``
     - ``rst_n`` alone in mid-program, with a burst outstanding
     - ``rst_n`` for 10 cycles during pattern 12 of a 40-pattern session on domain 2 (R = 1,
       latency 60 to 100), then an APB write and read of ``BASE_KEY_OFF`` starting in the first
       cycle after the release, and the program again
     - No PASS for the interrupted session, ``iso_req`` held through ``rst_n``, PREADY low and no
       event during ``rst_n``, the restarted session PASS
   * - ``top_reseed_stall``
     - No reseed stalls with slow memory
     - Four domains, P = 24, L = 32 (chain model), D = 1, S = 2, R = 1, W = 1 in reset mode,
       memory latency 100 cycles
     - Stall count zero, four PASS verdicts
   * - ``top_abort_start``
     - Software abort against the second START on one domain
     - Two sessions on domain 3, ``CTRL.SW_ABORT`` written when the header of the second START
       is seen on the host link
     - PASS then ABORT, result ABORTED, alarm
   * - ``top_abort_start_late``
     - ``abort_req`` after the second START has landed
     - Two sessions on domain 2, ``abort_req`` high for 200 cycles from 12 cycles after the
       header of the second START
     - PASS then ABORT, the second session isolated and reset, result ABORTED
   * - ``top_abort_shift``
     - Abort mid-shift, three domains in function
     - Domain 0, P = 40, ``abort_req`` in the middle of the shift of pattern 10
     - ABORT and no PASS, a completed domain reset before release, traffic of domains 1 to 3
       undisturbed
   * - ``top_abort_scan_hold``, ``top_abort_scan_hold_slow_se``
     - ``dom_scan_in`` holds at the edge that ends a session aborted in mid-shift
     - One LOC session, P = 3, L = 100 (chain model), D = S = R = W = 1, on domain 0, or on
       domain 2 of ``tb_slow_se.f``. ``abort_req`` raised after 20 shift pulses of phase 1 and
       held until the scan has stopped
     - ABORT, result ABORTED, the scan-in check
   * - ``top_budget_four``
     - Admission under a tight budget on four domains
     - Two sessions per domain, weights 5, 4, 3 and 2, ``BUDGET`` 9
     - Eight PASS verdicts, isolated weight never above 9, two domains isolated at once
   * - ``top_budget_race``
     - ``BUDGET`` written in an admission decision cycle
     - Domain 0 (weight 4) then domain 1 (weight 3) under ``BUDGET`` 9. The testbench lowers
       ``BUDGET`` to 5 in a write whose access phase is the decision cycle of the second
       admission, and puts back 9 eight cycles later
     - Two PASS verdicts, the value 5 first seen in the start-pulse cycle (checked by the
       testbench), no checker fires
   * - ``top_pwr_glitch``
     - Power loss mid-shift of a tested domain
     - Domain 1 (weight 3) and domain 0 (weight 4) under ``BUDGET`` 7, ``dom_pwr_on[1]`` low for
       120 cycles in the shift of pattern 4, then a second session on each domain
     - ERROR for the interrupted session, ``iso_req`` high through the power loss with the clock
       enable high and scan enable low, reset before release, the next session on domain 1 PASS,
       traffic of domains 2 and 3 undisturbed
   * - ``top_skip_heavy``
     - A descriptor heavier than ``BUDGET`` is skipped
     - Weight 12 under ``BUDGET`` 9, then a descriptor that fits
     - The heavy descriptor reported ERROR and never started, the next one runs and passes
   * - ``top_skip_unpowered``
     - A descriptor for a powered-down domain is skipped
     - Domain 2 held powered down from the release of ``rst_n`` (``+pwr_off_domain``,
       ``+pwr_off_cycles``), three descriptors
     - Domain 2 reported NOT_RUN, the other two PASS
   * - ``top_skip_invalid``
     - A descriptor with a zero pattern count is skipped
     - Domain 0 with 6 patterns, domain 1 with a pattern count of 0, domain 2 with 6 patterns
     - Domain 1 reported ERROR and never started, domains 0 and 2 PASS, alarm set, program
       result FAIL, no table read for the skipped descriptor
   * - ``top_status_flip``
     - A lost final STATUS is recovered by a poll
     - Domain 2, every STATUS from node 2 that shows ENDED with a tag gets payload bit 9
       inverted in front of the host, ``STATUS_TIMEOUT`` of 64
     - PASS, at least one READ of ``EP_STATUS`` after the loss, program ended
   * - ``top_seed_link_error``
     - A seed WRITE that runs out of attempts ends the session with ERROR
     - ``ATTEMPT_LIMIT`` 1, ``INJECT`` armed for a WRITE to domain 1 once pattern 3 has been
       reached, then a second session on domain 1
     - ERROR then PASS, ``LINK_ERRORS`` 0x100, domain reset before release
   * - ``top_link_s0_w1``, ``top_link_s0_w16``, ``top_link_s2_w1``, ``top_link_s2_w16``
     - Ring load per link and reseed stalls
     - Four domains, P = 48, L = 32 (chain model), D = 1, R = 1, S = 0 or 2, W = 1 or 16 in
       reset mode
     - Words per cycle on each link, counted while every domain is between its third and its
       last two patterns, below 85% (S = 0) or 75% (S = 2), stall count zero
   * - ``top_auth_unlock``
     - Unlock during a program, refusal, lockout until ``por_n``
     - Domain 0, P = 400. A right response while the program runs, a ring access (READ of
       ``EP_ID`` at node 1) during it and after it, three wrong responses, a right one in
       lockout, ``rst_n``, a right one, then ``por_n`` and a right one
     - UNLOCK_STATUS and ``AUTH_STATUS`` after every step, the right response is the model's
       ciphertext of the challenge from the case's unlock table, the refused access sends no
       packet,
       the access after the program reads ``0x4A4C0001``, no 32-bit slice of the key in any APB
       read, captured data register or read address
   * - ``top_tester_session``
     - A tester session found busy at program start is aborted
     - Unlock, then ring writes of ``EP_CFG0`` to ``EP_CFG2`` and START with tag 0x5A to node 0
       with no seeds, then a program with one session on domain 0
     - Tester session active before the program, the program session PASS, no hang
   * - ``top_slverr_desc``
     - A descriptor read error ends the program
     - SLVERR on the descriptor of a one-session program
     - No session report, result DESC_ERROR, ``fc_alarm``, domain 0 never isolated
   * - ``top_rst_stale``
     - Read data left over from before ``rst_n`` is not taken as a descriptor
     - Four domains, P = 40, R = 1, latency 150 to 250, ``rst_n`` with at least 3 bursts
       outstanding, the program again
     - Beats returned after the release, four PASS verdicts of the second program
   * - ``top_xmask_seed``, ``top_xmask_cleared``
     - Per-pattern X-masking
     - Domain 2, P = 8, W = 2 in reset mode, R = 2, X-prone chain 30 unmasked in the static mask
       and fed random data (never all zero) only in the capture of pattern 4, mask seed of
       entry 2 masking chain 30 through the unload, or cleared
     - PASS with the mask seed, FAIL of window 2 without it
   * - ``top_sw_start``
     - A program started by software
     - ``BASE_SW``, ``TRIG_EN.SW`` and ``CTRL.SW_START``, domain 1 (P = 6, W = 3, R = 2) and
       domain 3 (P = 4, W = 2, R = 1)
     - Two PASS verdicts, ``STATUS.TRIGGER`` 0, channel probes
   * - ``top_poll_single``
     - One status poll outstanding per domain
     - ``STATUS_TIMEOUT`` of 4, so a poll is due before the previous one returns, domain 0
       (P = 12, W = 4, R = 1) and domain 2 (P = 10, W = 2, R = 2)
     - Two PASS verdicts, polls on both domains, none offered while another is outstanding
   * - ``top_poll_quiet_sweep``, ``top_poll_quiet_sweep_slow_se``
     - No status poll within ``STATUS_TIMEOUT`` cycles of a tagged word, also of one that
       arrived before the START completion
     - 160 programs of 2 to 4 fault-free LOGIC sessions on one domain (P = 3 to 8, W = 1 to 4,
       R = 1 or 2), ``STATUS_TIMEOUT`` written before each program: every value from 2 to 80
       once on a rotating domain, and every value from 14 to 40 on all four domains. The same
       case in ``tb_slow_se.f``.
     - Verdicts and ``PROG_RESULT`` of every program against the model. At the host's channel
       ports no READ of ``EP_STATUS`` offered within ``STATUS_TIMEOUT`` cycles of a word with
       the session tag, and a tagged word before a START completion on every domain with
       sessions
   * - ``top_short_preload``
     - Preload of tables with one or two entries behind slow reads
     - Eight sessions, two per domain, each with a golden or seed table of one entry
       (P = 1 to 6, W = 1 to 255, R = 1 to 8), memory latency 0 to 150 cycles
     - Eight PASS verdicts, every START after the full preload, no read outside a table
   * - ``top_short_preload_2``
     - As ``top_short_preload`` on seed 35, which reaches a session whose START must wait for
       its only golden entry
     - As ``top_short_preload``
     - As ``top_short_preload``
   * - ``top_diag_faults``
     - Diagnosis: the fail log of each of 40 sampled stuck-at faults equals the model's first
       failing windows, including the end of logging after the endpoint's eighth entry
     - 40 sessions of P = 16, L = 8, W = 1 in reset mode, R = 4, one fault each, one session at
       a time. The log is read over APB (``FAIL_LOG0`` to ``FAIL_LOG3``, ``FAIL_POP``) while the
       program runs.
     - Every entry against the model (window, last pattern, signature), entries per session
       (all failing windows up to eight, a prefix of at least eight above), at least one log
       cut short after its eighth entry, no overflow of the 16-entry log.
       Each mismatch is printed with its fault. Entries are assigned to a session by domain and
       order, the session is closed after its report, and the next session of that domain must
       not have started by then.
   * - ``top_log_drop_int``
     - ``INT_STATUS.FAIL_LOG`` is set by entries written to the register fail log and never by
       one dropped on the full log.
     - Four LOGIC sessions, one per domain, run one at a time (``BUDGET`` 1), P = 16, W = 1 in
       reset mode, R = 4, each with one sampled stuck-at fault that fails 12 or more of the 16
       windows. Over APB only: ``FAIL_LOG1`` polled to LEVEL 16, FAIL_LOG cleared by
       ``INT_CLEAR``, ``FAIL_LOG0`` polled to OVERFLOW, FAIL_LOG cleared again and one entry
       popped, LEVEL polled to 16 again, then the log drained while the program runs and after
       it ends.
     - OVERFLOW clear and FAIL_LOG set at the first LEVEL 16, FAIL_LOG clear with OVERFLOW set
       and LEVEL 16 after the drop, FAIL_LOG set by the entry written after the pop, OVERFLOW
       held until the log is empty. Every entry against the model's failing windows (window,
       last pattern, signature), the first 16 with no gap, more than 16 entries read.
   * - ``top_secrecy``
     - Key secrecy: two devices with different keys are identical at every port until one is
       unlocked, and then differ only in the lock state bits.
     - ``tb_secrecy``, two ``jlb_top`` with the same inputs and TRNG words and keys from the
       model's table. Phase 1: a program of three sessions, reads of all 36 registers, a scan of
       every instruction code but RESPONSE, a submitted RING_ACCESS, three responses wrong for
       both. ``por_n``. Phase 2: the same with one response that is right for device B only.
     - Every output compared at every ``clk`` cycle. Phase 1: no difference. Phase 2: only the
       bits of the lock state table of the interface specification (Unlock Structure), device B
       unlocked with count 0 and reading ``EP_ID`` over the ring, device A locked with count 1
       and refused, and at least one difference seen.

The cases of ``top_abort_scan_hold`` and ``top_log_drop_int`` are written by
``dv/model/top_gen_hold_drop.py`` and driven by ``tb_top_hold_drop.svh``, which also holds the
scan-in check of every case. The case of ``top_poll_quiet_sweep`` is written by
``dv/model/top_gen_poll_power.py`` and runs its programs one after the other as the group error
tests do (`Group Session Error Tests`_), with its poll check in ``tb_top_poll_quiet.svh``.

The trigger and in-run tests below drive the triggers, the timer and the periodic test of one
domain, with the in-run monitor enabled. The cycle in which the scheduler sees a ``key_off`` edge
or a ``CTRL.SW_START`` pulse is not visible at the ports, so ``top_trig_collide`` cannot tell a
trigger in the cycle of the expiry from one just before it. It checks the outcome that holds in
every order: exactly one program runs, a key-off or software program leaves the expiry counted
in ``OVERRUN``, and a timer program ignores the key-off and refuses the software start.

.. list-table:: Trigger and in-run tests
   :header-rows: 1
   :widths: 16 28 32 24

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_keyon_base``
     - A key-on program is read from ``BASE_KEY_ON``.
     - ``TRIG_EN`` with SW, KEY_ON and KEY_OFF, ``BASE_SW`` and ``BASE_KEY_OFF`` at an unmapped
       address, ``key_on`` high for 8 cycles, sessions on domains 3 and 0
     - Two PASS, ``STATUS.TRIGGER`` 1, no read outside the program's tables
   * - ``top_keyon_abort``
     - Key-on aborts a key-off program.
     - Key-off program with 60-pattern sessions on domains 1 and 2 and a third one queued
       behind them, ``key_on`` when both domains shift pattern 8 or later, a key-on program
       with one session on each of the two domains
     - ABORT then PASS on both domains, no report for the queued descriptor, ``fc_alarm`` and
       ``STATUS.PROG_RESULT`` ABORTED with BUSY still set before any key-on session passes,
       ``STATUS.TRIGGER`` 1 and PASS at the end, ``ALARM_STATUS.PROGRAM``. Domains 1 and 2 are
       released only after a completed reset handshake, and domains 0 and 3 keep their clock
       and traffic.
   * - ``top_timer_overrun``
     - A timer program and an expiry during it
     - ``TIMER_PERIOD`` 2, ``TRIG_EN.TIMER``, one session on domain 2 (P = 80, L = 32, chain
       model) that lasts past the second expiry, the timer switched off once ``OVERRUN`` reads
       1, then ``TRIG_EN`` with KEY_ON and KEY_OFF (bases unmapped) and both keys pulsed during
       the program
     - First descriptor read 1 to 16 cycles after the first expiry, ``OVERRUN`` exactly 1,
       ``INT_STATUS.OVERRUN``, BUSY and not ABORTING after the key pulses, ``STATUS.TRIGGER``
       3, PASS, and no program in the two periods after the end
   * - ``top_sw_refused``
     - A software start while a program runs is refused.
     - Key-off program on domain 2 (P = 40), ``CTRL.SW_START`` during pattern 4 with
       ``TRIG_EN.SW`` set and ``BASE_SW`` at a program for domain 0, then
       ``CTRL.CLEAR_REFUSED``
     - ``STATUS.START_REFUSED`` and its interrupt set, the session still shifting, the bit
       cleared by ``CLEAR_REFUSED``, PASS, ``STATUS.TRIGGER`` 2, domain 0 never isolated
   * - ``top_trig_disabled``
     - Disabled triggers start nothing.
     - ``TRIG_EN`` 0 with every base at a valid program and ``TIMER_PERIOD`` 1, ``key_on``,
       ``key_off`` and ``CTRL.SW_START``, then ``TRIG_EN`` with SW and KEY_OFF and ``key_on``
       again, then ``key_off``
     - For 3,072 and 1,024 cycles no BUSY, no read, no report and no isolation, ``OVERRUN`` 0,
       ``START_REFUSED`` set by the disabled software start, then the key-off program PASS
   * - ``top_trig_collide``
     - Key-off and software starts that meet a timer expiry
     - ``TIMER_PERIOD`` 1 with TIMER, KEY_OFF and SW enabled and three programs sharing one
       session on domain 1, a ``key_off`` rise at offsets -8 to +4 cycles from 13 successive
       expiries, then the end of a ``CTRL.SW_START`` write at offsets -8 to +4 from the next 13
     - One report per round, either a timer program with no overrun (and the software start
       refused) or the other trigger's program with exactly one overrun and no refusal, and
       both outcomes seen in each sweep
   * - ``top_inrun_periodic``
     - The periodic in-run test of one domain and its time
     - ``TIMER_PERIOD`` 4, one program per domain with one session (P = 64, L = 32, D = 1,
       S = 1, W = 8, R = 4, chain model), each run on two consecutive expiries,
       ``BASE_TIMER`` moved to the next domain's program during the second run, memory latency
       8 with ARREADY and RVALID always high
     - 16 PASS in order, every program ended within its period, ``OVERRUN`` 0, zero reseed
       stalls, the trigger-to-release time and its terms against the in-run test time of the
       interface specification (scan exact). The tested domain's ``dom_iso_req`` falls only
       after a completed reset handshake, every untested domain keeps ``dom_clk_en`` high, is
       never isolated, has no traffic error and consumes a word at least every 8 cycles, and
       every report is a PASS of the tested domain.
   * - ``top_inrun_unlock``
     - An unlock attempt during an in-field session
     - Timer program on domain 1 (P = 320, L = 32, W = 16, R = 8), a wrong response, a right
       response and a ring WRITE of START to node 1 over JTAG while the domain shifts
     - Failure count 1 after the wrong response, unlocked with count 1 after the right one
       (UNLOCK_STATUS and ``AUTH_STATUS``), the ring write refused with no header on the ring,
       the session in mid-shift after every step, zero reseed stalls, PASS, the monitor
       assertions as in ``top_inrun_periodic``, and an ``EP_ID`` read over the ring accepted
       after the program

The reset tests lock the unlock engine out with three wrong responses, request a challenge and
start a key-off program with one session on each domain (P = 96, W = 16, R = 8). A second scan
of CHALLENGE is started, and at its bit 32, with one domain in mid-shift, the reset is asserted
alone for 400 cycles. Every port of the reset's row in the interface specification (Resets) is
checked at each ``clk`` edge of the reset from which the row applies to it. From the first cycle after the release an APB write
and read back, a TAP access with an instruction load, and a new program start are made, each
with its result checked. These and the clean-up tests are listed below.

.. list-table:: Reset and clean-up tests
   :header-rows: 1
   :widths: 16 28 32 24

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_reset_por``
     - ``por_n`` alone in mid-traffic, lockout ends
     - ``por_n`` low in the shift of domain 0 and of the CHALLENGE scan
     - Every output at its reset value and ``dom_iso_req`` low during the reset. After it:
       ``BASE_KEY_OFF`` write and read in the first cycle, ``TRIG_EN`` and ``BUDGET`` at reset
       values, ``STATUS`` idle with no result, ``AUTH_STATUS`` unlocked 0, lockout 0, count 0,
       IDCODE selected, the instruction load captures 0001, a right response unlocks, SYNC
       first to every endpoint, no report for the cut sessions, the new program passes on four
       domains.
   * - ``top_reset_rst``
     - ``rst_n`` alone in mid-traffic, lockout kept
     - ``rst_n`` low in the shift of domain 1 and of the CHALLENGE scan
     - During the reset PREADY, ``trng_ready``, ``fc_event_valid``, ``fc_alarm``, ``irq``,
       ``dom_scan_en``, ``dom_rst_req`` and ``dom_scan_in`` low, ARVALID high only for the
       address presented at the assertion, RREADY high while beats are owed,
       ``dom_clk_en`` high, ``dom_iso_req`` unchanged, and the CHALLENGE scan completes with
       ``jtag_tdo_en`` high and the captured challenge. After it, as for ``por_n`` but with
       lockout 1 and count 3 kept, a right response still refused, every isolated domain reset
       before its release, no read while owed beats remain, the new program passes.
   * - ``top_reset_trst``
     - ``trst_n`` alone in mid-traffic, lockout kept
     - ``trst_n`` low in the shift of domain 2 and of the CHALLENGE scan
     - ``jtag_tdo_en`` low and an APB read of ``ID`` served during the reset. After it: IDCODE
       selected, the instruction load captures 0001, lockout 1 and count 3, a right response
       refused, ``TRIG_EN`` and ``BUDGET`` kept, a ``key_off`` pulse in the first cycle
       ignored, the running program passes on four domains, then a second program passes.
   * - ``top_reset_pwr``
     - Power-down of one domain alone in mid-traffic
     - ``dom_pwr_on[3]`` low for 400 cycles in the shift of domain 3 and of the CHALLENGE scan
     - From the fourth edge ``dom_clk_en[3]`` high, ``dom_scan_en[3]`` low, ``dom_iso_req[3]``
       unchanged. The CHALLENGE scan completes unchanged, lockout kept, ERROR for domain 3 and
       PASS for the other three with traffic undisturbed, domain 3 reset before release, SYNC
       first to endpoint 3, a ``key_off`` pulse in the first cycle ignored, then a second
       program passes.
   * - ``top_reset_drain``
     - Read beats owed across ``rst_n`` are drained before the next read.
     - Four domains, P = 24, W = 8, R = 2, at most four bursts outstanding, a pause of 5,000
       cycles inside a burst once four are out, ``rst_n`` for 20 cycles 200 cycles into the
       pause, then the program again
     - During the reset no new read address after edge 2 and RREADY high while beats are owed.
       After it no read address until every owed beat has arrived, the burst of an address held
       across the assertion included, and four PASS verdicts of the second program
   * - ``top_rst_handshake``
     - A read selected when ``rst_n`` asserts is issued, counted and drained (RR-2).
     - Four domains, P = 24, W = 4, R = 2, ARREADY at 30%, ``rst_n`` for 20 cycles asserted
       in the cycle of an address handshake after the address waited two cycles, repeated up
       to 20 times until a read follows, then the program again
     - A new address presented at edge 1 or 2 after the assertion, none after edge 2, every
       beat of it and of the older bursts taken before the first read after the release, no
       PASS for the cut sessions and four PASS verdicts of the next program. The case fails
       on a scheduler that drops the selected read.
   * - ``top_relock_trst``, ``top_relock_wrong``
     - A relock while no program runs aborts a tester session.
     - Unlock, ring writes of ``EP_CFG0`` to ``EP_CFG2`` and START with tag 0x5A to node 0
       with no seeds, 5,000 cycles with the session active, then a ``trst_n`` pulse or one
       wrong response, then a program with one session on domain 0
     - Domain 0 reset and released after the relock with no program and no report,
       ``EP_STATUS`` read after a new unlock shows tag 0x5A, ENDED, ABORT, the program session
       PASS
   * - ``top_unlock_pulse``
     - A short ``rst_n`` pulse during an unlock never delivers the RESPONSE twice.
     - ``rst_n`` low for 5 cycles (11 ns, under two TCK periods) at 2 to 90 cycles after the
       Update-DR of a RESPONSE (nine offsets), with one and then two challenge requests ahead
       of it, each followed by an unlock with no pulse, then a program with one session on
       domain 0. Responses come from the PRESENT-80 model.
     - Up to 38 cycles the attempt is abandoned and counts nothing, from 70 cycles a wrong
       response counts exactly one failure (UNLOCK_STATUS and ``AUTH_STATUS``), the status is
       valid and idle after every pulse, every following unlock succeeds with the count
       unchanged, and the session PASS
   * - ``top_early_slverr``, ``top_early_link``
     - Late beats of a session that ended early are not taken by the next session on its
       domain.
     - Two sessions on domain 1 (P = 16, W = 4, R = 2). The first ends early by SLVERR on its
       seed entries 0 and 1, or by a link error on a WRITE after pattern 2 with
       ``ATTEMPT_LIMIT`` 1. Its seed burst of entries 4 to 7 is held 3,000 cycles in the
       memory.
     - A held burst outstanding when the end is first seen at a port, no read of the second
       session's tables while it is out, ERROR then PASS with the second session's own seeds

The reset tests take the rules below where the interface specification is open.

* A trigger in the first cycle after ``trst_n`` or a power-down, while a program runs, is
  ignored like any key-off during a program. The tests pulse ``key_off`` in that cycle and check
  that the program ends with exactly one report per session and that no second program follows.
* In the early-end tests the memory holds the ended session's later seed bursts for 3,000
  cycles, or until a read of the next session's tables arrives, whichever is first. Such a read
  while a held burst is still out is an error. A memory that held the beats until the next
  session is admitted would deadlock a correct design, because the domain is not admitted again
  until the context's own bursts have drained.
* A JTAG scan cut by ``por_n`` or ``trst_n`` is followed as the interface specification
  (Unlock Resets) requires.
* After a drain the tests expect ``AXI_ERRORS`` to be zero.

Top-Level Results
-----------------

The figures below were measured by ``make test`` in the tests named. Run times are wall-clock
times of the simulator in the run of ``make test``, on an eight-core machine shared with other
jobs, and do not include the generation step. They are given as a guide only.

.. list-table:: Top-level results (make test)
   :header-rows: 1
   :widths: 40 34 26

   * - Quantity
     - Value
     - Test
   * - Reseed stall cycles, L = 32, D = 1, R = 1, memory latency 100
     - 0 over 92 pattern intervals
     - ``top_reseed_stall``
   * - AXI beats per pattern, four domains reseeding every pattern
     - 3.67
     - ``top_reseed_stall``
   * - kyupy verdict agreement, 300 sampled stuck-at faults
     - 300 of 300
     - ``top_faults300``
   * - Length and run time of the 300-fault test
     - 30,946 cycles, 156 s
     - ``top_faults300``
   * - Longest wait of one pattern with fail drains on every domain (limit 1,000 cycles)
     - 0 cycles, 48 of 48 verdicts agree
     - ``top_credit_stall``
   * - Host link load, S = 0, W = 1 (budget 85%)
     - 82.4%. The links from node 0 to the host carry 79.1%, 75.9%, 66.5% and 63.2%.
     - ``top_link_s0_w1``
   * - Host link load, S = 0, W = 16 (budget 85%)
     - 58.7%. The links from node 0 to the host carry 58.3%, 61.1%, 63.8% and 66.6%.
     - ``top_link_s0_w16``
   * - Host link load, S = 2, W = 1 (budget 75%)
     - 73.4%. The links from node 0 to the host carry 71.1%, 65.0%, 62.4% and 59.5%.
     - ``top_link_s2_w1``
   * - Host link load, S = 2, W = 16 (budget 75%)
     - 52.3%. The links from node 0 to the host carry 54.7%, 57.4%, 60.0% and 62.6%.
     - ``top_link_s2_w16``
   * - Seed and golden writes on the host link in the load window, S = 0, W = 1
     - 173 five-word pushes, 1 seed push of 3 words, 3 other writes
     - ``top_link_s0_w1``
   * - Reseed stall cycles in the four load runs
     - 0 in each
     - ``top_link_s0_w1``, ``top_link_s0_w16``, ``top_link_s2_w1``, ``top_link_s2_w16``
   * - Peak isolated weight under ``BUDGET`` 9
     - 9, with two domains at once
     - ``top_budget_four``
   * - Read beats taken in the 1,000 cycles after ``rst_n`` with bursts outstanding
     - 132
     - ``top_rst_stale``
   * - ENDED STATUS packets dropped and status polls after them
     - 2 dropped, 1 poll
     - ``top_status_flip``
   * - Run time of the JTAG unlock test (57 scans)
     - 24 s
     - ``top_auth_unlock``
   * - Trigger to release of the tested domain, L = 32, D = 1, S = 1, P = 64, memory latency
       8
     - 2,465 to 2,485 cycles over eight runs (2,465 and 2,467 on domain 0), against the
       2,433 to 4,096 cycles of the in-run test time on domain 0. Terms on domain 0:
       start 96 to 98, isolation 9, scan 2,338 (formula 2,338), drain 6, reset 8, release 8.
     - ``top_inrun_periodic``
   * - First descriptor read after a timer expiry
     - 3 cycles in every run
     - ``top_inrun_periodic``, ``top_timer_overrun``
   * - Latest trigger before a timer expiry that still starts its own program
     - A ``key_off`` rise 3 cycles before the expiry, or a ``CTRL.SW_START`` write whose access
       phase ends 2 cycles before it. Later ones lose to the timer.
     - ``top_trig_collide``
   * - Run times of the trigger tests
     - ``top_keyon_base`` 3 s, ``top_keyon_abort`` 5 s, ``top_timer_overrun`` 12 s,
       ``top_sw_refused`` 5 s, ``top_trig_disabled`` 9 s, ``top_trig_collide`` 18 s,
       ``top_inrun_periodic`` 28 s (35,406 cycles), ``top_inrun_unlock`` 21 s (15,039 cycles)
     - Trigger tests
   * - Fail log entries of 40 diagnosis sessions
     - 273 entries, no mismatch
     - ``top_diag_faults``
   * - Cycles compared between two devices with different keys
     - 39,012 with no difference, then 35,191 with 15,618 differing only in lock state bits
     - ``top_secrecy``
   * - Run times of the diagnosis and key secrecy tests
     - 35 s and 30 s
     - ``top_diag_faults``, ``top_secrecy``
   * - Read beats owed at ``rst_n`` during the memory pause
     - 26
     - ``top_reset_drain``
   * - Wait states of the first APB write after ``rst_n`` and after ``por_n``
     - 2 and 2
     - ``top_reset_rst``, ``top_reset_por``
   * - Cycles from a ``trst_n`` relock to the release of the tester's domain
     - 30
     - ``top_relock_trst``
   * - Run times of the reset tests
     - 24 to 30 s
     - ``top_reset_por``, ``top_reset_rst``, ``top_reset_trst``, ``top_reset_pwr``
   * - Run times of the relock tests
     - 13 s each
     - ``top_relock_trst``, ``top_relock_wrong``
   * - Run times of the early end tests
     - 6 s each
     - ``top_early_slverr``, ``top_early_link``

The link loads are averages over the cycles in which every domain is between its third and its
last two patterns. With one-pattern windows nearly every seed leaves with its golden entry in one
5-word WRITE (7 ring words), because the scheduler holds a seed push briefly for the golden
credit (Credits in the interface specification). The loads change with the simulator seed,
because the memory latency is random.

Top-Level Limits
----------------

The ring links are probed by hierarchical reference, so the load runs depend on the instance
names ``u_host`` and ``g_domain[k].u_domain.u_node`` and the port names of the host and node.
The request channel probes depend in the same way on the port names of ``u_host``. A poll
held back by the host is counted from the cycle it is offered, because the host takes one READ
per domain at a time and would otherwise hide a second one.

The corrupted STATUS is produced by forcing the host's ring input, because ``INJECT`` corrupts
requests only. The testbench checks that the force does not reach the node 3 register.

The budget monitor sees isolation, not admission, so it cannot catch a weight that is held
between admission and isolation. The bound checker in the design covers that interval.

``top_abort_start`` gives the abort before the START lands (the START is refused and the domain
is never isolated), and ``top_abort_start_late`` after it (the domain is isolated and reset).
Which branch is taken depends on ring timing, and each test reports the isolation count.

The in-run monitor is enabled only by the trigger cases, because the other cases start sessions
on domains that they do not name as tested. The trigger-to-release formula bounds the program
start from below only, because the interface specification gives no cycle count for CLEAN,
admission and the session set-up. The timer expiry is placed from the ``TRIG_EN`` write and
confirmed by the first descriptor read, so a timer that fired up to 13 cycles late would go
unseen. No test drives a key-on edge during a key-off program while ``TRIG_EN.KEY_ON`` is clear.

The diagnosis test cannot predict how many entries a session with more than eight failing
windows logs, because that depends on the drain rate. It checks the rule of the interface
specification (Register Fail Log) and reports the count. Its sessions of one-pattern windows at
L = 8 stall about 5 cycles per pattern (``MEASURE`` lines of ``top_diag_faults``), as listed in
`Known Issues`_ for short patterns, and no target is checked there.

``tb_secrecy`` drives both devices from models that follow device A, which is valid only while
the outputs agree. In the second phase they differ only on TDO and read data, which feed no
model. The outputs are compared once per ``clk`` cycle, at the falling edge. The first ten cycles
with a difference are printed with the name of every output that differs, and the names are
expanded from ``jlb_tb_device_ports.svh``, so every output of ``jlb_top`` is named. A copy of
the bench in a scratch folder that inverted ``axi_arqos``, one address of ``dom_mem_addr`` and
``dom_repair_done`` of the twin for three cycles, and ``dom_rep_si`` for one, failed with those
names in its four difference lines. That copy is not committed.

No top-level test drives a tester ring access that is under way at ``rst_n``. Whether read beats
are owed at the ``rst_n`` of ``top_reset_rst`` depends on timing, so the owed-beat rule is driven
by ``top_reset_drain`` and ``top_rst_stale``. The early end tests hold one seed burst (entries 4
to 7). The relock tests observe the release of the tester's domain, not ``sched_ep_abort``
itself.


Random Initial State
====================

Every test starts the design from unknown values in four-state simulation. The entries of
``dv/tests_random_init.txt`` run the same testbenches a second time with the flops of the named
modules started from random two-state values. Each entry has the option
``random_init=<seed>:<module>[,<module>]``, and the test runner takes the simulator options for
it from ``JLB_SIM_RANDOM_INIT_OPT`` and ``JLB_SIM_RANDOM_MODULE_OPT``, which the make include
sets. An entry whose options are not set fails. The entries are listed below.

.. list-table:: Tests from a random initial state
   :header-rows: 1
   :widths: 36 48 16

   * - Test
     - Modules started at random
     - Seed
   * - ``common_fifo_rinit``
     - ``jlb_fifo``
     - 101
   * - ``common_rst_sync_rinit``
     - ``jlb_rst_sync``
     - 102
   * - ``common_cdc_fast_to_slow_rinit``
     - ``jlb_cdc_hs``
     - 103
   * - ``iso_first_cycle_rinit``
     - ``jlb_iso``
     - 104
   * - ``iso_rst_n_pulse_rinit``
     - ``jlb_iso``
     - 105
   * - ``regs_counters_rinit``
     - ``jlb_regs``
     - 106
   * - ``regs_apb_rules_rinit``
     - ``jlb_regs``
     - 107
   * - ``ring_random_clean_1_rinit``
     - ``jlb_snet_host``, ``jlb_snet_node``, ``jlb_ep_link``
     - 108
   * - ``ring_reset_1_rinit``
     - ``jlb_snet_host``, ``jlb_snet_node``, ``jlb_ep_link``
     - 109
   * - ``ring_power_report_1_rinit``
     - ``jlb_snet_host``, ``jlb_snet_node``, ``jlb_ep_link``
     - 110
   * - ``auth_unlock_1_rinit``
     - ``jlb_auth``
     - 111
   * - ``auth_reset_first_access_rinit``
     - ``jlb_auth``
     - 112
   * - ``cluster_single_rinit``
     - ``jlb_snet_host``, ``jlb_domain``
     - 113
   * - ``cluster_abort_rinit``
     - ``jlb_snet_host``, ``jlb_domain``
     - 114
   * - ``top_keyoff_one_rinit``
     - ``jlb_top``
     - 121
   * - ``top_keyoff_all_rinit``
     - ``jlb_top``
     - 122
   * - ``top_abort_shift_rinit``
     - ``jlb_top``
     - 123
   * - ``top_rst_mid_rinit``
     - ``jlb_top``
     - 124

The testbenches drive every reset high at time zero and assert it 1 ps later, so that flops
started from two-state values see a falling reset edge, because the simulator models an
asynchronous reset by its edge. A reset made inside the design by a synchronizer can start low
in a two-state run and then never fall, so the flops behind it keep their random values until
the first clock edge, where hardware holds them by the reset level. The top-level and unlock
testbenches therefore turn assertions on only after the first edge of each clock, and the memory
model checks ARVALID and RREADY during ``rst_n`` from the second ``clk`` edge on. No other check
is relaxed.

All 109 unit tests (every simulation entry of the common, isolation, ring, unlock, cluster and
register lists) were also run once with random starts, outside ``make test``. They passed, so no
result depended on the start values of a design flop.

Memory BIST and Repair
======================

Memory Model
------------

The memory part of the reference model (``dv/model/jlb_mbist_model.py``) is written from the
chapter Memory BIST and Repair of the interface specification. It encodes the setup block and the
March elements, and gives MATS+, March C-, March SS and March LR as element lists. It computes the
four backgrounds per address, the operation sequence of the engine, the failing bits, fail flags,
saturating failing read count and fail records of a session, and the engine run length
``sum over m of (b*k*N_m + L_m + 3)``. A behavioral memory holds the four fault classes: stuck-at,
transition (a cell that cannot rise or cannot fall), coupling (an aggressor transition inverts a
victim bit or forces it to a value) and address decoder aliasing (one address reaches the word of
another). Words without a fault are run as NumPy vectors and the others one operation at a time in
issue order. The repair chain part shifts an image twice into a chain with optional broken or
stuck stages, compares the readback and updates on a match. The repair table entry and its CRC-32
are built and checked as the specification gives them.

The model checks (``mem_model_checks``, ``python3 dv/model/test_mbist_model.py``) are listed below.

.. list-table:: Memory model checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Content
   * - ``element_encoding``, ``setup_round_trip``
     - March C- words of the setup block by hand, and every algorithm and geometry through
       encode and decode
   * - ``background_bits``
     - Vector and scalar backgrounds against the bit formula of the specification
   * - ``session_time``
     - 10,246 cycles for March C-, one background, 1,024 words, read latency 3
   * - ``operation_order``
     - Address order of a down element and the checkerboard with one column bit
   * - ``fault_free_passes``
     - Four algorithms on five geometries with four backgrounds
   * - ``vector_engine_against_brute``
     - 60 random fault sets and read data bus faults against an engine that runs every operation
       through one memory, two sessions each
   * - ``march_c_detects_each_class``
     - 240 random faults of the four classes detected by March C-, March SS and March LR
   * - ``fifo_overflow_and_records``, ``count_saturates``
     - First eight records and overflow, the saturation of the count at 2^24 - 1 with a stuck read
       data bit on eight memories of 65,536 words
   * - ``repair_register_format``, ``repair_fixes_repairable``
     - The 41-bit testbench collar register, repairable faults that fail before and pass after
       the repair, and an image for the wrong row that still fails
   * - ``chain_load``, ``crc_against_zlib``, ``repair_table_entry``
     - Chains of the right, shorter and longer length, broken and stuck, CRC-32 against zlib, and
       entries with a bad CRC, length 0 and length 513

Collar Models
-------------

Each domain of the device harness holds a ``jlb_tb_mem_domain`` with up to eight
``jlb_tb_mem_collar`` instances. A collar holds a sparse SRAM of up to 65,536 words with the
geometry set by the test, the read latency pipeline, the fault table, two spare rows, a spare data
bit and the repair register of the testbench format (41 bits, memory 0 next to ``dom_rep_so``).
The domain model links the registers into one chain, adds extra stages on request, injects a
broken or stuck stage, and drives noise on the read data in cycles without a read, so that a
compare in the wrong cycle fails. Concurrent assertions check that no operation is issued while
test enable is low, that the bus and the chain stay quiet outside MEMORY and REPAIR sessions (the
session kind is taken from the START on the host link), that test enable is high only while the
domain is isolated and out of the handshakes, and that every operation stays inside the memory's
geometry. The memory model bench (``dv/tb/memmodel``) runs the collars with an engine of its own
against the model before any RTL. The fuse shadow of ``jlb_tb_axi_mem`` reads as zero until the
test sets it valid, and counts any beat read before that.

Memory Tests
------------

The generator ``dv/model/top_gen_mem.py``, called by ``dv/tb/top/gen.sh``, writes each memory case
as a program image, the usual settings file and a memory file (``.mcfg``) with the collar
geometries, faults, chain settings, the steps of the case and the model's expectations. The steps
are run by ``tb_top_mem.svh`` in ``tb_top``, or in ``tb_top_boot``, which sets ``RepairBaseReset``
and ``RepairAutoReset`` of ``jlb_top`` for the boot cases. Every memory case checks the reports of
each domain in order against the model, every fail log entry (read as it arrives, with ``KIND``)
against the model's failing reads of its session, the final ``MEM_FLAGS``, ``dom_repair_done``,
the collar repair registers, and the memory, collar, responder and traffic models. The tests are
listed below.

.. list-table:: Memory top-level tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``top_mem_geometries``
     - March C- (backgrounds 0, 1) and March SS (backgrounds 2, 3) on the 13 memories of the test
       plan, four domains at once
   * - ``top_mem_big``
     - March C- on a 65,536-word memory with faults at the highest addresses
   * - ``top_mem_campaign``
     - 56 faults, 14 of each class, one per session over the four algorithms and backgrounds,
       one session at a time, ``MEM_FLAGS`` read after every report
   * - ``top_mem_repair``
     - Two repairable faults per memory: FAIL, repair from the fuse image, PASS, then an image
       for the wrong row and FAIL
   * - ``top_mem_chain_broken``
     - A broken and a stuck chain: repair FAIL, no update, alarm and ``REPAIR_FAIL``
   * - ``top_mem_inrun``
     - MEMORY session on domain 1 under the in-run monitor while the others carry traffic
   * - ``top_mem_abort_*``, ``top_mem_por_*``, ``top_mem_rst_*``, ``top_mem_pwr_*``
     - Abort, ``por_n``, ``rst_n`` or power-down in mid-memory test (``_memory``) or mid-repair
       (``_repair``), outputs at reset values, an access in the first cycle after, and a session
       that passes afterwards
   * - ``top_mem_crc_setup``, ``top_mem_crc_image``
     - CRC error injected by ``INJECT`` on the setup block WRITE or the image WRITE, resent once
   * - ``top_mem_time``
     - Engine run of March C-, one background, 1,024 words, read latency 3, against the formula
   * - ``top_mem_mr1_boot``, ``top_mem_mr1_power``, ``top_mem_mr1_rst``
     - MR-1: boot repair of the four domains with no software; a power cycle of domain 1 during a
       key-off program with the repair ahead of the head and the MEMORY descriptor waiting;
       ``rst_n`` during a boot repair and the request raised again
   * - ``top_mem_mr2_fuse_wait``, ``top_mem_mr2_crc``
     - MR-2: no read of the fuse shadow and no isolation for 3,000 cycles before it is valid; a
       corrupted entry ends ERROR with the alarm and no WRITE on the ring
   * - ``top_mem_mr3_rst_keep``, ``top_mem_mr3_pwr_rst``, ``top_mem_mr3_pwr_update``
     - MR-3: ``dom_repair_done`` kept through ``rst_n``, cleared by a power drop during ``rst_n``
       and by power drops swept across the update cycle
   * - ``top_mem_mr4_stuck_bit``
     - MR-4: a stuck read data bit, FAIL and both memories flagged
   * - ``top_mem_mr5_pwr_ended``
     - MR-5: power-down right after the ENDED status of a failing session, ``MEM_FLAGS`` against
       the model

Repair Request and Memory Reset Tests
-------------------------------------

These tests exercise the repair requests, the memory and repair outputs across aborts and
resets, and the findings of the memory review (Design Review Results). Their cases come from
``dv/model/top_gen_repair.py``, which takes every collar register, fail flag, fail count, repair
table entry and verdict from the memory model (`Memory Model`_). It also checks each table CRC
against Python's ``zlib.crc32`` and the stuck-bit fail count against a count of its own. The
failing read count of the stuck-bit case is read from ``EP_MEM_RESULT`` by a ring access over
JTAG after an unlock. The cases run in ``tb_top`` through ``tb_top_repair.svh``. The boot cases run
in ``tb_top_boot``, which sets ``RepairBaseReset`` to 0x18000 and ``RepairAutoReset`` to 0xF.
Each test waits for every report and then checks the verdicts in order per domain, the collar
repair registers, the repair update count, ``REPAIR_STATUS``, ``dom_repair_done``, the
interrupt and alarm bits it names, the collar, responder and traffic models, and that every
domain is back in function. A probe on the host link recomputes the CRC of every request.
Throughout a reset the memory and repair outputs must hold their reset values, checked from the
first edge of ``por_n``, the third of ``rst_n`` and the fifth after ``dom_pwr_on`` falls.
``dom_repair_done`` must stay low through ``por_n`` and a power-down and keep its value through
``rst_n``.

.. list-table:: Repair request and memory reset tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - ``top_rep_mr1_boot``
     - Boot bench, fuse shadow valid, no software access
     - Four repairs PASS, every collar loaded as the model, no APB access before the last
       ``dom_repair_done``, no alarm
   * - ``top_rep_mr1_rst``
     - Boot bench, ``rst_n`` for 20 cycles 10 cycles into the shift of domain 3
     - ``dom_repair_done`` kept through the reset, the requests of every unloaded domain
       pending again 8 cycles after the release, one update per domain, all loaded
   * - ``top_rep_mr1_power``
     - Boot bench, key-off program of MEMORY sessions on domains 0, 2 and 1 under ``BUDGET``
       0x30, domain 1 powered down for 50 cycles while domain 0 runs, fuse shadow invalid
       until domain 2 has run 300 cycles
     - Domain 1 not isolated while its request waits, START kinds REPAIR, REPAIR, MEMORY on
       domain 1, every MEMORY session PASS, ``POWER_RETURN`` set, program PASS
   * - ``top_rep_mr2_fuse``
     - Boot bench, fuse shadow invalid for 2,000 cycles
     - No isolation and no fuse shadow read while invalid, every request pending, then four
       repairs PASS
   * - ``top_rep_mr2_crc``
     - Boot bench, CRC of the domain 2 entry corrupted
     - Domain 2 ERROR with no request packet on the ring, its collars empty, ``REPAIR`` alarm
       and ``REPAIR_FAIL`` interrupt, the other domains loaded
   * - ``top_rep_mr3_rst_keep``, ``top_rep_mr3_pwr_rst``
     - Software repair of domain 0, then ``rst_n`` for 30 cycles, or of domain 1, then a
       30-cycle power-down during ``rst_n``
     - ``dom_repair_done`` kept through ``rst_n``, low after the power-down, first
       ``REPAIR_STATUS`` read agrees, a second repair PASS
   * - ``top_rep_mr3_pwr_update``
     - Domain 2 powered down for 30 cycles 0 to 3 cycles after the last shift cycle and inside
       the update cycle, in five repairs
     - ``dom_repair_done`` low after each drop, reports PASS or ERROR, a last repair PASS
   * - ``top_rep_mr4_stuck``
     - Read data bit 0 of domain 3 stuck at 1, eight memories of 16 words, March C- on two
       backgrounds
     - FAIL, ``MEM_FLAGS`` 0xFF, ``EP_MEM_RESULT`` read over JTAG with the model's count of 704
       failing reads
   * - ``top_rep_mr5_pwr_ended``
     - Two MEMORY sessions on domain 2 with different faults, power-down right after the
       second ENDED status reaches the host
     - ``MEM_FLAGS`` equal to the model's flags of each session
   * - ``top_rep_<abort>_mem``, ``top_rep_<abort>_rep`` for ``abort_pin``, ``abort_sw``,
       ``por``, ``rst`` and ``pwr``
     - ``abort_req`` (50 cycles), ``CTRL.SW_ABORT``, ``por_n``, ``rst_n`` (20 cycles) or a
       power-down (40 cycles) 100 cycles into a MEMORY session of domain 1, or 40 cycles into
       the repair shift of domain 2 beside a program on domain 3
     - Outputs quiet, no update, ``REPAIR_STATUS`` read in the first cycle after the release
       (request kept through an abort, cleared by ``por_n`` and ``rst_n``), ABORT or ERROR as
       specified and no report of a session cut by a reset, then the program or repair again
       PASS
   * - ``top_rep_crc_setup``, ``top_rep_crc_image``
     - ``INJECT`` armed for WRITEs to the domain after its ``EP_CFG2`` WRITE, and again after
       each corrupted packet until the block WRITE is hit
     - The block sent with a bad CRC and again whole, the applied START after it, the engine
       after that START, PASS, collars as the model
   * - ``top_rep_inrun``
     - LOGIC program on domains 0, 2 and 3 (domain 2 with a wrong golden), then a MEMORY
       session on domain 1 under the in-run monitor
     - ``VERDICTn`` of the other domains unchanged, their clock and traffic undisturbed, PASS
   * - ``top_rep_budget``
     - Software requests: domain 1 while a MEMORY session holds the whole ``BUDGET`` 0x30, then
       domains 0, 2 and 3 with ``REPAIR_WEIGHT`` 0x18
     - Reset values of the repair registers, domain 1 held until the session ends, two
       repairs at once at most and at least, domain 3 after domains 0 and 2
   * - ``top_rep_fail_alarm``
     - Broken chain on domain 2, then automatic repair on domain 0 and a power cycle of it
     - FAIL with ``REPAIR_FAIL``, ``REPAIR``, ``irq`` and ``fc_alarm`` and their clearing,
       ``POWER_RETURN`` and a second repair of domain 0 on its own request, domain 2 held until
       software asks again

Memory Results
--------------

The figures below were measured by ``make test`` in the tests named. Run times are wall-clock
times of the simulator in the run of ``make test``, on a shared eight-core machine.

.. list-table:: Memory results
   :header-rows: 1
   :widths: 46 30 24

   * - Quantity
     - Value
     - Test
   * - Engine run of March C-, one background, 1,024 words, read latency 3 (formula 10,246)
     - 10,246 cycles
     - ``top_mem_time``
   * - Cycles from ``dom_iso_ack`` rising to ``dom_mem_test_en`` rising
     - 6
     - ``top_mem_time``
   * - Faults of the campaign, fail log entries compared, ``MEM_FLAGS`` reads after a report
     - 56 (14 per class), 186, 56
     - ``top_mem_campaign``
   * - Length and run time of the 65,536-word test
     - 656,245 cycles, 147 s
     - ``top_mem_big``
   * - Length and run time of the geometry test
     - 54,407 cycles, 48 s
     - ``top_mem_geometries``

The unit tests of ``dv/tb/mbist`` alone cover every line and branch of ``jlb_mbist``,
``jlb_mbist_log``, ``jlb_mbist_fail_fifo`` and ``jlb_bisr`` with the exclusions applied
(``dv/coverage/run.py`` over ``dv/tb/mbist/tests.txt``).

Memory Limits
-------------

* March SS runs on every geometry of the plan but not on the 65,536-word memory, which runs March
  C- with one background only, to keep the test list short.
* The saturation of the failing read count is checked by the model and by the engine's unit test
  and proof. At the top level the count is not visible, and the stuck read data bit case checks
  the verdict, the flags and the first logged reads only.
* The CRC error on the image WRITE is placed by writing ``INJECT`` when the scheduler channel
  offers the ``EP_CFG2`` WRITE before it. The test counts the WRITEs at each address and fails if
  the error hit another request, which a change of the host timing can cause.
* The power drops of ``top_mem_mr3_pwr_update`` are placed by the shift count of the image. The
  log shows the update one to four edges after the drop, so the synchronized power flag falls
  before, in and after the update cycle.
* The collar SRAM keeps its content through a power-down. Every algorithm writes each word
  before reading it, so only a transition fault on the first write could tell the difference,
  and no case has one there.

Broadcast to Identical Domains
==============================

Group sessions are tested at every level. The scheduler runs them alone against endpoint models
(`Group Sessions`_), the ring testbench checks group delivery and the host's group channel
(`Group Delivery Tests`_, `Host Group Channel Tests`_), and the cluster testbench checks the
endpoint's group rules (`Group Sessions in the Cluster`_). The top-level tests of this chapter
run group sessions on the whole block. The group cases compare each member with the same
descriptor run alone on its domain and measure the acceptance figures, and the error tests add
ring errors, resets, aborts and the cases of the design review.

Group Cases
-----------

The generator ``dv/model/top_gen_group.py``, called by ``dv/tb/top/gen.sh``, writes the group
cases. A group session is modelled as one session per member with
the descriptor's configuration, tables and mask, so each member gets its own verdict, fail log
entries and signatures from the reference model, with kyupy responses for the gate-level plant and
the behavioral chain model for L = 32. A fault is given to one member only, and the other members
run the fault-free plant. The generator also writes, for every group descriptor, the register
writes that each member must apply from the group stream: the configuration words, the 16 mask or
setup block words, every seed and golden entry of the tables in order, the START word with the
tag of the admission and, for MEMORY, both masks, and one GO. Tags are counted over the program's
admissions from 1. Each descriptor gets tables of its own, so the AXI reads of every descriptor
can be counted apart. The memory group case is built on the memory case of ``top_gen_mem.py``,
with identical memories in its members. The generator checks that its gate table equals the one
written by ``top_gen.py``, because the fault nets index that table.

Besides the usual settings and expectation files, a group case has a ``.gcfg`` file with the
expected group writes, the table address ranges, the pairs of sessions that must report alike,
and the settings of the acceptance runs. ``tb_top_group.svh`` reads it in ``tb_top``.

Group Checks
------------

A probe on ``node_ep_rx_flit`` of every node decodes each packet handed to the endpoint, checks
its CRC and applies the endpoint's group receive rules of the interface specification (group
expected sequence number, GSYNC, duplicates). The register writes a member applies from the group
stream are thereby known without a look inside the endpoint. At the end of the program the bench
adds the checks listed below to those of every top-level test (`Top-Level Tests`_).

.. list-table:: Group checks
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Pass condition
   * - Group writes per member
     - Every member applies, per group session, the model's configuration, mask or setup block
       and START word, the model's seed and golden entries exactly once and in order, the
       preload of two entries (or the whole table) before START, and one GO after START. A
       MEMORY session writes no ``EP_CFG0`` or ``EP_CFG1``.
   * - Own stream of a member
     - From the applied group START until isolation is released, the member's own channel
       writes only ``EP_FAIL_REMOVE``.
   * - Table reads
     - Every word of every seed, golden, mask and setup table is read exactly once, so a group
       descriptor reads the same bytes as the same descriptor run alone.
   * - Member against alone
     - The fault collector verdict of a member's group session equals that of the same
       descriptor run alone on that domain afterwards. Both are also checked against the model,
       with the fail log entries.
   * - Reseed stalls
     - Zero stall cycles in every member's group session, counted by the domain monitor, and
       all patterns of the session seen.
   * - Link loads
     - In the steady state of each phase (every domain past its second pattern and two or more
       from its end), the host-to-node 0 load of the group is at most a third of that of the same
       four sessions run one per domain, and the node 3 to host load with the group stays under
       the bound of the architecture.
   * - Start skew
     - For every GO, taken from its first send on the host link, the first shift cycles
       (``dom_clk_en`` with ``dom_scan_en``) of the members isolated at that send lie within
       three cycles of each other, plus the cycles that GO waited at the nodes between them
       (interface specification, Group Context). The wait at a node is GO's hop on the links
       beyond one cycle, and more than 6 fails. Every such member of
       a LOGIC group must shift, and every LOGIC group of two or more members must be checked. A
       GO that is sent again reaches some members late, so its skew is reported and not checked.

The collar models take the session kind from the START seen on the host link. In group sessions
the kind is taken from the START that the probe sees applied at each member.

Group Tests
-----------

The group tests are listed below. They are in ``dv/tb/top/tests.txt`` and run in ``make test``.

.. list-table:: Group tests
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Checks
   * - ``top_group_two``
     - LOGIC group of domains 1 and 2, P = 8, L = 8, S = 1, W = 4 cumulative, R = 2, random
       mask seeds, domain field 3, then the same descriptor alone on domain 1
     - Both members PASS, domains 0 and 3 never isolated, group writes, equal table reads,
       member against alone
   * - ``top_group_three``
     - LOGIC group of domains 0, 1 and 3, P = 8, W = 1 in reset mode, R = 4, a stuck-at fault
       in domain 3 only, then the descriptor alone on each member with the same fault
     - Domain 3 FAIL with the model's first failing windows in the fail log, domains 0 and 1
       PASS, group writes, equal table reads, member against alone
   * - ``top_group_four``
     - LOGIC group of all four domains, P = 12, D = 2, S = 2, W = 2 cumulative, R = 3, weight
       2, a stuck-at fault in domain 0 only
     - Domain 0 FAIL with the model's fail log, the others PASS, group writes, table reads
   * - ``top_group_beside``
     - Session of domain 3, then a group of domains 0 and 1 (W = 1, a fault in domain 1 that
       fails several windows), then sessions of domains 2 and 3, ``STATUS_TIMEOUT`` 0x80
     - Every verdict and fail log entry against the model, member fail drains with status
       polls beside the group stream, only ``EP_FAIL_REMOVE`` on a member's own channel
   * - ``top_group_memory``
     - MEMORY group of domains 0 and 2 with identical memories, March C- on two backgrounds, a
       stuck-at and a transition fault in domain 2 only, then the descriptor alone on each
       member
     - Reports, fail log records and ``MEM_FLAGS`` against the memory model, group writes with
       the setup block and both masks, equal setup block reads, member against alone
   * - ``top_group_load_s0``, ``top_group_load_s2``
     - Group of four at L = 32, D = 1, R = 1, W = 1 in reset mode, P = 48, S = 0 or 2, isolation
       acknowledged after 3, 41, 12 and 77 cycles, then the same four sessions one per domain
     - Zero reseed stalls in the group sessions, host-to-node 0 load at most a third of the
       separate sessions', node 3 to host load under 85% (S = 0) or 75% (S = 2)

The testbench cover include holds five cover points of these tests: a group START applied with
two, three and four members (``c_top_group_two``, ``c_top_group_three``, ``c_top_group_four``), a
MEMORY group (``c_top_group_memory``), and a group session in which exactly one member fails and
the others pass (``c_top_group_fault_one``). ``top_group_two`` hits the first,
``top_group_three`` the second and the last, ``top_group_four`` the third and the last, and
``top_group_memory`` the first, the fourth and the last. All five are hit in ``make coverage``.

Group Session Error Tests
-------------------------

The error, reset and review cases of group sessions are written by
``dv/model/top_gen_group_err.py``, run by ``dv/tb/top/gen.sh``, and driven by
``tb_top_group_err.svh``. They use the behavioral chain plant with L = 8, D = 1 and S = 1, so the
reference model gives every member's goldens and verdict from the same descriptor run alone. A
case holds one or more programs in one memory image. The testbench starts them one after the
other with ``key_off`` and checks, after each, every member's fault collector events against the
model in order per domain and ``STATUS.PROG_RESULT``, then clears the alarm and interrupt. A
member that the specification ends early takes its verdict from it (ERROR for a group link error
or a power loss, ABORT for a program abort, ERROR or NOT_RUN for a skipped group). After the last
program the usual end checks of `Top-Level Tests`_ run, and ``GROUP_STATUS.ACTIVE`` must be low.
The case of ``top_group_power_drop`` is written by ``dv/model/top_gen_poll_power.py`` with the
same case classes and driven by ``tb_top_group_power.svh`` beside this flow.

Ring errors are made by the testbench. A word is inverted in one bit on the input port of a node
(``ring_in_flit``) or of the host (``ring_host_flit``), for one cycle, so the packet is corrupted
from that node on and the members before it receive it intact. A request is picked among the
host's first sends on the host link by opcode, address and occurrence in its program, and a
response by opcode and source node on the return link. A STATUS is lost by forcing every word of
it to zero in front of the host. The driving register must not see the force. A group header
whose ``seq`` lies behind the one after the newest sent is counted as a resend.

The start skew check of `Group Checks`_ also runs in these tests, among the members that shift
after a GO that was sent once. A member that leaves the group or loses power before its first
shift is not counted. In ``make test`` every such GO gives a skew of 1 to 3 cycles except in
``top_group_error_status_lost``, where the GO waited 5 cycles in the insertion FIFOs of nodes 1
and 2 and the skew was 8 cycles, within the bound of three plus those waits (Known Issues). The GOs that ``top_group_error_crc_go`` corrupts were
sent again and gave 3 to 22 cycles, reported only.

.. list-table:: Group session error tests
   :header-rows: 1
   :widths: 16 28 32 24

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_group_error_crc_gwrite``
     - A corrupted GWRITE is NACKed by the members from the corrupted node on, resent, and
       applied exactly once by every member.
     - Group {0,1,2,3}, P = 24, W = 4, R = 1: the 3rd, 7th, 11th and 15th seed refill corrupted
       on the link into node 0, 1, 2 and 3 (payload word 1). A second session (P = 8) with its
       mask GWRITE corrupted into node 1 and its configuration into node 3
     - Every member PASS as the model, a NACK from each corrupted node, at least one resend
   * - ``top_group_error_crc_gsync``
     - A corrupted GSYNC is resent and synchronizes every member.
     - Four sessions on {0,1}, {2,3}, {0,1}, {2,3}, each beginning with a GSYNC, whose trailer
       is corrupted into node 0, 2, 1 and 3 in turn
     - As above
   * - ``top_group_error_crc_go``
     - A corrupted GO is resent and every member starts.
     - Four sessions on {0,1,2,3}, P = 6, the GO of session k corrupted into node k (GO bit)
     - As above
   * - ``top_group_error_crc_status``
     - A STATUS of a member that fails its CRC at the host is never used.
     - Group {0,1,2,3}, P = 16, the 2nd to 5th STATUS of members 0 to 3 after the START
       corrupted in front of the host (``seeds_used_low`` bit 1)
     - Every member PASS as the model
   * - ``top_group_error_crc_nack``
     - A lost NACK is recovered by the response timeout, and a NACK lost from one member only by
       the others.
     - ``RESP_TIMEOUT`` 0x100. Group {0,1,2,3}, P = 24: a refill corrupted into node 2 with the
       NACKs of members 2 and 3 corrupted, later one into node 0 with the NACK of member 0
       corrupted
     - Every member PASS as the model, the refills resent
   * - ``top_group_error_status_lost``
     - Lost STATUS of one member only delay the group.
     - ``RESP_TIMEOUT`` 0x100. Group {0,1,2,3}, P = 16, every STATUS of member 1 dropped for 400
       cycles from the START
     - Every member PASS as the model, STATUS dropped and group requests resent
   * - ``top_group_error_attempt_limit``
     - A group link error ends the session of every member with ERROR through the abort path,
       and the program goes on.
     - ``ATTEMPT_LIMIT`` 1, group {0,1,2}, P = 16, ``INJECT`` armed for a GWRITE to mask 0111 at
       pattern 4 of member 0, then group {0,1,2} (P = 8) and a single session on domain 3
     - ERROR for the three members, then PASS, ``GROUP_LINK_ERRORS`` 1, ``LINK_ERRORS`` 0, a
       GSYNC after the error, every domain back in function
   * - ``top_group_error_power_loss``
     - A member's power loss ends the group with ERROR, and the next group on the returned
       member begins with a GSYNC and passes.
     - Group {0,1,2}, P = 30, member 1 powered down for 120 cycles in mid-shift of pattern 4. A
       long session on domain 3 keeps the next group descriptor at the head until the power has
       returned
     - ERROR for the three members, PASS for the rest, ``dom_iso_req[1]`` high while off and a
       domain reset before its release, the first group request to member 1 after the return a
       GSYNC
   * - ``top_group_power_drop``, ``top_group_power_drop_slow_se``
     - A member that loses power for a few cycles while its group is set up ends the group with
       ERROR, and every node keeps the packets whole.
     - 54 LOGIC groups (P = 6, W = 2, R = 2) over nine member sets of two, three and four
       members, each group of two or three beside a session of a domain outside it. Once
       ``GROUP_STATUS`` read over APB shows SETUP, ``dom_pwr_on`` of one member low for 1 to 30
       cycles, 0 to 40 cycles later (20 to 40 in two runs of three), the highest member in 27
       runs and a lower one in 27. Each program followed by one of the same descriptors with no
       drop. The same case in ``tb_slow_se.f``.
     - ERROR for every member of the dropped group, the model's verdicts for the session beside
       it and for the following program, whole packets on all five links and the four receive
       ports, the first group request to a member after its power returned a GSYNC, all 54
       drops made
   * - ``top_group_error_reset_por``, ``top_group_error_reset_rst``,
       ``top_group_error_reset_trst``
     - Each reset alone in mid-session of a group, then an access in the first cycle after it.
     - Group {1,2,3}, P = 40, W = 8, R = 1, the reset asserted for 200 cycles in mid-shift of
       pattern 6 of member 2. An APB read of ``GROUP_STATUS`` in the first cycle after the
       release, then a new program with group {1,2,3} and a single session on domain 0
     - The port checks of the reset tests during the reset. After ``por_n`` and ``rst_n``
       ``GROUP_STATUS`` reads 0, no report for the cut sessions, isolated members reset before
       release (``rst_n``), SYNC first to every endpoint and GSYNC first on the group channel,
       and every session of the new program PASS. After ``trst_n`` ``GROUP_STATUS`` shows the
       running group, the first DR scan gives IDCODE and both programs pass
   * - ``top_group_error_abort``
     - A program abort in mid-session ends every member with ABORT.
     - Group {0,1,2,3}, P = 40, ``abort_req`` for 200 cycles in mid-shift of pattern 6 of
       member 2, then a new program with the group
     - ABORT for every member, program ABORTED, no member isolated after its abort line fell,
       the next program PASS
   * - ``top_group_br1_stale_ack``
     - BR-1
     - Group {2,3} (P = 6), then {0,1} (P = 5 or 6, picked at random) at least twice and until
       the group acknowledgement held by members 2 and 3 lies 2 to 4 ahead of the next group
       ``seq``, at most 24 times, then {2,3} with a new configuration and 40 more masked chains, its GSYNC
       corrupted into node 3
     - Every member's verdict as the model in every program, the NACK of member 3 carrying the
       held acknowledgement, the GSYNC resent
   * - ``top_group_br2_abort_start``, ``top_group_br2_abort_resend``
     - BR-2
     - Group {0,2,3}, P = 12. ``abort_req`` for 200 cycles from the cycle after the START
       trailer left the host, or from the header of its resend after the START was corrupted
       into node 2. Then a new program with the group
     - ABORT for every member, the abort line of every member raised and lowered, no START on
       the link into a member and no isolation of it after its line fell, the next program
       PASS
   * - ``top_group_br3_iso_timeout``
     - BR-3
     - ``HS_TIMEOUT`` 4 (64 cycles), the isolation acknowledge of domain 1 delayed 400 cycles.
       Group {0,1,2}, P = 12, R = 1, then the same descriptor alone on domains 0 and 2
     - Members 0 and 2 PASS as the model and as their sessions alone, member 1 ERROR and back
       in function
   * - ``top_group_leave_before_start``
     - A member that leaves through its own abort path in the cycle before the group START is
       formed gets no START, and the program ends.
     - The case of ``top_group_g3_two_members`` with ``STATUS_TIMEOUT`` 8. The group START is
       held until the first status poll completion of member 1 has arrived and been held back.
       That completion is given to member 1's context with ``link_error`` one cycle before the
       hold is released.
     - Member 0 PASS as the model and as its session alone, member 1 ERROR, both domains back
       in function
   * - ``top_group_leave_after_start``
     - A member that leaves through its own abort path in the cycle after the group START naming
       it is formed meets the START under its abort line. The START is dropped, the member is
       never isolated for it and reports ERROR, and the group goes on without it.
     - The case of ``top_group_g3_two_members`` with ``STATUS_TIMEOUT`` 8. The first completion
       on member 1's own channel is held back until the first beat of the group START (mask
       0011) has left the group context, and is given with ``link_error`` in the next cycle.
       The abort line of member 1 rose 2 cycles before the START trailer reached node 1.
     - Member 0 PASS as the model and as its session alone, member 1 ERROR, the START trailer
       at node 1 seen with the abort line high and ``dom_iso_req[1]`` low, no isolation of
       domain 1 until its report, exactly one GO, to mask 0001
   * - ``top_group_br4_over_budget``
     - BR-4, weight times members over ``BUDGET``
     - ``BUDGET`` 100, group {0,1,2} of weight 40, then a session on domain 3 of weight 40 and a
       group {0,1,2} of weight 30
     - ERROR for members 0, 1 and 2 as the first three events in member order, then PASS
   * - ``top_group_br4_powered_down``
     - BR-4, a member powered down at the head
     - Domain 2 powered down for 1,500 cycles from before the trigger, group {0,1,2}, then a
       session on domain 3
     - NOT_RUN for members 0, 1 and 2 as the first three events in member order, then PASS

The SYNC-first check of the reset tests applies only after a reset that arms it. ``trst_n``
arms no endpoint, so ``top_group_error_reset_trst`` requires no packet since that reset.

``top_group_leave_after_start`` and ``cluster_group_abort_start`` were also run on a copy of the
design whose endpoint refuses a START from a GWRITE under the abort line, the case of GR-4
(Design Review Results). Both failed: the cluster test saw ``RESP_REFUSED`` in the group
acknowledgement, and the top-level test saw member 0 end with ERROR and no GO sent.

The group error tests take the rules below where the interface specification is open.

* A skipped group gives its reports before any other report of the program when it is the
  first descriptor, so they are the first events seen.
* After ``trst_n`` the group session goes on untouched, and ``GROUP_STATUS`` read in the first
  cycle shows it in RUN with every member still in the group.

Group Results
-------------

The figures below were measured by ``make test`` in the tests named. Run times are wall-clock
times of the simulator in the run of ``make test``, on an eight-core machine shared with other
jobs.

.. list-table:: Group results
   :header-rows: 1
   :widths: 46 30 24

   * - Quantity
     - Value
     - Test
   * - Reseed stall cycles of every member, group of four, L = 32, D = 1, R = 1, W = 1,
       isolation acknowledged after 3, 41, 12 and 77 cycles (target 0)
     - 0 over 48 patterns per member at S = 0 and at S = 2
     - ``top_group_load_s0``, ``top_group_load_s2``
   * - Cycles between the first shift of the first and the last member after one GO (bound
       3), measured by the start skew check
     - 1 for members 1 and 2 and for members 0 and 1, 3 for members 0 to 3 and for members 0,
       1 and 3
     - ``top_group_two``, ``top_group_beside``, ``top_group_three``, ``top_group_four``,
       ``top_group_load_s0``, ``top_group_load_s2``
   * - Host-to-node 0 load, group against the same four sessions one per domain (target at most
       a third), S = 0
     - 20.8% against 82.5%, ratio 0.252
     - ``top_group_load_s0``
   * - Host-to-node 0 load, group against separate sessions, S = 2
     - 18.5% against 73.6%, ratio 0.251
     - ``top_group_load_s2``
   * - Node 3 to host load with the group (bound 85% at S = 0, 75% at S = 2)
     - 70.7% at S = 0, 63.1% at S = 2
     - ``top_group_load_s0``, ``top_group_load_s2``
   * - Loads of the links leaving nodes 0, 1 and 2 with the group, S = 0
     - 38.4%, 56.1% and 73.8%
     - ``top_group_load_s0``
   * - Table bytes read by the group descriptor and by the same descriptor alone (seeds,
       goldens, mask)
     - 64, 16 and 64 bytes each, every word once
     - ``top_group_two``
   * - Setup block bytes read by the MEMORY group descriptor and by each member alone
     - 64 bytes each, every word once
     - ``top_group_memory``
   * - Group writes applied per member (no duplicate, no bad CRC)
     - 37, 43, 45 and 77 words in the two-, three-, four-member and beside cases, 19 in the
       MEMORY case
     - ``top_group_*``
   * - Run times of the seven tests
     - 3.1 s, 5.3 s, 5.0 s, 5.9 s, 4.8 s, 21.3 s and 18.8 s
     - ``top_group_two`` to ``top_group_load_s2`` in list order

Group Cases on the Netlist
--------------------------

``make pnr-gl`` runs 16 of the group cases on the synthesized ``jlb_top`` without timing, each
once on the RTL and once on the netlist with the same seed and settings. Both runs must pass, and
their fault collector verdicts and ``MEASURE`` lines must be equal. The netlist wrapper
(``dv/tb/gl/jlb_gl_top.sv``) drives the probes on the five ring links, on ``node_ep_rx_flit`` of
every node, on the controller reset and on the program end pulse from the registers behind them
in the RTL. These keep their names in the netlist, and ``dv/tb/gl/gen_probes.py`` finds them
there for each run by the list in ``dv/tb/gl/probes.txt``, failing when any bit is missing. The
member probe, the table reads, the pairs, the start skew with its GO hops and the load figures
therefore run on the netlist as they do on the RTL. With the probes held idle instead,
``top_group_two`` fails on the netlist because its group checks never run.

Every case passed on both in the gate-level step of ``make pnr``, with equal verdicts and
measures. The synthesis document (Layout Results) lists every test of the step with its figures.

The other 12 group cases are left out of the step, because the wrapper cannot give them what
they need. A force on a probe changes only the probe and not the netlist, so the ring corruptions
of the five ``top_group_error_crc_*`` cases, ``top_group_error_status_lost``,
``top_group_br1_stale_ack`` and ``top_group_br2_abort_resend`` never happen there.
``top_group_error_abort`` and ``top_group_br2_abort_start`` watch the endpoint abort, whose probe
is idle, and ``top_group_leave_before_start`` and ``top_group_leave_after_start`` force the
scheduler, which is left out of the gate-level build. The first 11 were run once on the netlist,
and each failed or differed from the RTL for that reason. ``top_group_leave_after_start`` has not
been run on the netlist.

Group Limits
------------

* The member probe decodes the ring with its own copy of the endpoint's group receive rules and
  does not model the group member flag. These tests have no member that leaves its group, and
  leaving members, CRC errors, resets and aborts are tested in `Group Session Error Tests`_.
* A member's fail log entries and those of its session alone are each checked against the model,
  not against each other. Their fault collector verdicts are also compared directly.
* The separate sessions of the load comparison run after the group in the same program, and their
  START writes are spread by the setup of each domain, so the comparison uses the steady state of
  each phase only.
* The start skew is checked for a GO sent once. A GO sent again reaches some members after a
  NACK and a resend, so its skew is only reported. A MEMORY group session has no shift cycle, so
  its start is not checked.

Launch-on-Shift Transition Test
===============================

LOS sessions are tested at every level. The model checks its LOS timing and transition frames
against cycle-by-cycle evaluations (`Model Checks`_), the scheduler and register tests cover the
launch rule (`Launch Rule in the Scheduler`_, `Register Block`_), and the cluster tests check
the sequence, reseeds, waits, aborts, windows and mode changes of one domain (`Cluster Tests`_,
`Pattern Time`_). The top-level tests of this chapter run LOS sessions on the whole block. The
directed tests follow every LOS session at the ports and measure the acceptance figures, and the
transition fault tests compare verdicts and fail logs with the reference model.

LOS Cases
---------

``dv/model/top_gen_los_dir.py`` writes the directed LOS cases and ``dv/model/top_gen_los.py``
the transition fault cases and the plant check, both called by ``dv/tb/top/gen.sh``. A session
of a LOS case has a ``los_session`` line with its domain, isolation count, ``L``, ``D``, ``S``
and ``P``, which the LOS monitor reads. A transition case adds three lines per session:
``tfault`` (net and direction), ``init`` (a file with the plant state before the session) and,
where it is set per session, ``iso_delay_session`` (domain, session index and isolation
acknowledge delay). The expected signatures, verdicts and fail logs come from
``transition_capture`` of the model (`Model Interface`_). Transition faults are drawn from the
sample of the interface specification (Transition Faults, Fault Sample), half of each direction.

The campaign cases spread their faults over the four domains in turn, one fault and one random
plant state per session. Each session has 16 patterns, one window and a reseed every 4 patterns.
The divider and settle are set per domain, and so is the isolation acknowledge delay (2, 9, 31
and 70 cycles), so that the plant clocks in function for a different number of edges before
each session. The diagnosis cases take one-pattern windows in reset mode at ``D`` of 1 and ``S``
of 0, where the scan-out bit of ``V1`` decides the launch of the pattern after. Their faults are
picked from the failing-window classes of the model (one window, every window, more windows than
the fail FIFO holds, and a few), with the faults whose log depends on that bit taken first. A
few sessions have seeds drawn pattern by pattern until the fault fails every window, or more
than eight, because few sampled faults do so under random patterns.

Transition Fault Plant
----------------------

``jlb_tb_plant_gates`` applies the delay rule of the interface specification (Transition
Faults, Fault Model) to the faulty net at every active edge. It keeps the driver value of the
net's previous evaluation and the ``clk`` cycle of that evaluation, and shows the AND (STR) or
OR (STF) of the old and new driver values when the previous active edge was exactly one cycle
earlier. A file gives the flop state before a session. The testbench loads it in the first
cycle of the session with ``dom_clk_en`` low, the first lead-in cycle, which for a group member
comes after GO, and prints the number of states set (``plant_states_set``). A run fails when a
transition session has no state, when a session ends before its state was set, and when a
capture edge falls between setting the state and the first shift.

The rule and the state loading were each broken in a copy of the testbench to show that the
checks see it. Plants without the delay, with AND and OR swapped, with the delay at any gap
between active edges, and storing the shown value instead of the driver value each failed
``top_plant_check``. A bench that never set the plant state failed ``top_los_diag``, and so did
one that set it at the start of isolation. The copies are not committed.

LOS Checks
----------

The LOS monitor (``tb_top_los.svh``) follows every LOS session of a case at the ports, cycle by
cycle, from the ``los_session`` lines. It checks a lead-in of at least ``max(S,1)`` cycles, the
shift pulses every ``D`` cycles with scan enable high, the launch as the last shift pulse, the
capture pulse one cycle later as the only cycle of the pattern with scan enable low, the ``S``
trailing settle cycles, waits only after the trailing settle, and the end of the unload phase.
Each pattern time less its wait cycles must equal the model's ``pattern_cycles``. After an abort
the first cycle that leaves the schedule must have ``dom_clk_en`` high and ``dom_scan_en`` low,
and so must every later cycle until the domain is released. Isolation released in mid-session is
an error. At the end the monitor prints a ``MEASURE los`` line per domain with the patterns, the
pattern time, the model's figure and the wait cycles, and, where the case sets them, the link
loads beside the budgets of the design review results (Launch-on-Shift Transition Test) and the
registers ``SCAN_EN_ONE_CYCLE`` and ``LAUNCH_SKIPS``. The checks of every top-level test
(`Top-Level Tests`_) also apply. The domain monitor counts and checks LOS patterns as well, from
the chain length and mode that the case gives for every LOS session, also in the transition
fault and diagnosis campaigns.

The testbench cover include holds four LOS cover points of these tests: a wait in a LOS session
(``c_top_los_wait``), a LOS pattern at ``S`` of 0 (``c_top_los_settle0``), a LOS capture at a
divider above 1 (``c_top_los_divider``) and an abort in a LOS session (``c_top_los_abort``).

LOS Tests
---------

The directed LOS tests are listed below. They are in ``dv/tb/top/tests.txt`` and run in
``make test``.

.. list-table:: LOS tests
   :header-rows: 1
   :widths: 16 28 32 24

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_los_group``
     - A LOS group session gives each member the model's verdict and fail log.
     - Group {0,1,3} in LOS, P = 8, L = 8, S = 1, W = 1 in reset mode, R = 2, a stuck-at fault
       in member 1 only, then the descriptor alone on member 1
     - Member 1 FAIL with the model's fail log, members 0 and 3 PASS, the group checks, member
       against alone, LOS monitor
   * - ``top_los_inrun``
     - The periodic in-run test of each domain in LOS
     - ``TIMER_PERIOD`` 4, one program per domain with one LOS session (P = 64, L = 32, D = 1,
       S = 1, W = 8, R = 4, chain model), each run on two consecutive expiries, memory latency
       8
     - Every report a PASS of the tested domain, zero LOS wait cycles, the in-run monitor as in
       ``top_inrun_periodic``, LOS monitor
   * - ``top_los_abort_launch``, ``top_los_abort_capture``
     - An abort that the endpoint sees in the launch cycle or in the capture cycle
     - Domain 1, P = 12, L = 32 (chain model), D = 1, S = 1, W = 4, R = 4. A first run aborted
       in mid-shift gives the latency from ``abort_req`` to the ports. The second run is aborted
       so that the abort meets the launch or the capture of pattern 5, and the third runs to
       its end.
     - The first abort cycle at the predicted cycle, ``dom_clk_en`` high and ``dom_scan_en``
       low from then on, ABORT, ABORT and PASS, the domain reset before its release
   * - ``top_los_late_seed``
     - A late seed in LOS waits after the trailing settle only.
     - Domain 2, P = 24, L = 8, S = 2, W = 4, R = 1, the seed table reads from entry 8 held for
       1,500 cycles
     - At least one wait, every wait after the trailing settle, PASS on the model's goldens
   * - ``top_los_after_loc``
     - LOC and LOS in turn on one domain, each in the mode of its own START
     - Seven sessions on domain 0 (P = 8, L = 8), dividers 1 to 3, settles 0 to 2, a stuck-at
       fault in one session of each mode with W = 1 in reset mode
     - Verdicts and fail logs as the model, LOS monitor on the LOS sessions
   * - ``top_los_stall_s0``, ``top_los_stall_s2``
     - Reseed stalls and link loads in LOS
     - Four domains, P = 48, L = 32 (chain model), D = 1, R = 1, W = 1 in reset mode, S = 0 or
       2
     - Zero LOS wait cycles, every link below 85%, the node 3 to host load at most the
       review's 72.7% (S = 0) or 68.6% (S = 2), and the host link load reported against the
       review's 84.8% or 80.0%
   * - ``top_los_rst_por``, ``top_los_rst_rst``, ``top_los_rst_trst``, ``top_los_pwr``
     - Each reset alone in mid LOS session, and an access in the first cycle after it
     - Four LOS sessions (P = 96, L = 8, S = 0, 1, 2 and 0 by domain, W = 16, R = 8) and a
       CHALLENGE scan. ``por_n``, ``rst_n``, ``trst_n`` or the power of domain 3 low for 400
       cycles at pattern 12 of domain 0, 1, 2 or 3, then the program again
     - The port checks and first-cycle accesses of the reset tests (`Top-Level Tests`_), LOS
       monitor on every session
   * - ``top_los_skips``
     - The launch rule at the top level, from the scheduler and over JTAG
     - ``tb_slow_se.f``, ``ScanEnOneCycle`` 4'b1011. A MEMORY descriptor with the launch bit,
       LOS on domain 2, settle 0 on domain 2 and a LOS group {1,2}, each skipped, between
       descriptors that run (LOS at settle 0 on domain 3, LOC on domains 0, 1 and 2). Then,
       after an unlock, ``EP_CFG0`` and START over JTAG to domain 2 in LOS and at settle 0, and
       LOC at settle 1.
     - ERROR for the skipped descriptors (the group once per member), ``LAUNCH_SKIPS`` 4,
       ``SCAN_EN_ONE_CYCLE`` 0xB, both JTAG STARTs answered 0x0006 with the domain not
       isolated, the LOC START accepted

Transition Fault Tests
----------------------

The transition fault tests are listed below. They are in ``dv/tb/top/tests.txt`` and run in
``make test``.

.. list-table:: Transition fault tests
   :header-rows: 1
   :widths: 16 28 32 24

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_los_tfaults300``
     - Verdicts agree with the model for 300 sampled transition faults in LOS.
     - 300 sessions over the four domains, one fault each (150 STR and 150 STF), P = 16,
       L = 8, W = 16, R = 4, ``D`` and ``S`` of (1, 0), (1, 2), (2, 0) and (1, 1) by domain,
       a plant state per session, isolation delays 2, 9, 31 and 70 cycles by domain
     - At least 99% agreement, every disagreement printed, no pattern waits more than 1,000
       cycles, every plant state set
   * - ``top_loc_tfaults100``
     - The same in LOC, where the launch edge can follow the last shift edge
     - 100 sessions as above, 50 at ``D + S`` of 1 (domains 0 and 3) and 50 at ``D + S`` of 2
       (domains 1 and 2)
     - As above
   * - ``top_los_diag``
     - Diagnosis: the fail log of each of 40 transition faults equals the model's first
       failing windows.
     - 40 sessions of P = 16, L = 8, D = 1, S = 0, W = 1 in reset mode, R = 4, one at a time,
       each with its own isolation delay of 1 to 120 cycles. Faults whose log depends on the
       scan-out bit of ``V1`` are taken first.
     - Every entry against the model as in ``top_diag_faults``
   * - ``top_los_diag_group``
     - The same in group sessions, where the plant clocks in function until GO
     - 8 groups of all four members with the diagnosis settings, one fault per member,
       member isolation delays of 3, 41, 12 and 77 cycles, the plant state set after GO
     - As above, per member

LOS Results
-----------

The figures below were measured by ``make test`` in the tests named, or printed by its
generation step (``dv/tb/top/gen.sh``). Run times are wall-clock times of the simulator in the
same run, on a machine shared with other jobs, and are given as a guide only.

.. list-table:: LOS results (make test)
   :header-rows: 1
   :widths: 40 34 26

   * - Quantity
     - Value
     - Test
   * - LOS pattern time, every ``L``, ``D``, ``S`` of the test plan (target at most
       ``L*D + 6``)
     - Exactly ``(L-1)*D + 2 + S`` in 120 of 120 settings (`Pattern Time`_)
     - ``cluster_los_timing_*``
   * - LOS wait cycles, four domains reseeding every pattern, L = 32, D = 1, R = 1, W = 1
       (target 0)
     - 0 over 48 patterns per domain at S = 0 and at S = 2, pattern time 33 and 35 cycles
     - ``top_los_stall_s0``, ``top_los_stall_s2``
   * - Host link load in the same runs, against the design review's 84.8% (S = 0) and 80.0%
       (S = 2)
     - 84.8% and 79.9%. The links from node 0 to the host carry 74.0%, 63.4%, 60.3% and
       56.7% at S = 0, and 77.1%, 74.6%, 68.7% and 65.5% at S = 2.
     - ``top_los_stall_s0``, ``top_los_stall_s2``
   * - Node 3 to host load (bound 72.7% at S = 0, 68.6% at S = 2)
     - 56.7% and 65.5%
     - ``top_los_stall_s0``, ``top_los_stall_s2``
   * - Verdict agreement with the model, 300 sampled transition faults in LOS (target 99%)
     - 300 of 300, of which the model detects 226
     - ``top_los_tfaults300``
   * - Verdict agreement with the model, 100 sampled transition faults in LOC
     - 100 of 100, of which the model detects 72
     - ``top_loc_tfaults100``
   * - Plant states set, and functional edges of the plant before the state was set
     - 300 of 300 and 100 of 100, 8 to 76 edges
     - ``top_los_tfaults300``, ``top_loc_tfaults100``
   * - Fail log of 40 LOS diagnosis sessions with one transition fault each, against the
       model's first failing windows
     - 126 entries, no mismatch. 24 sessions fail one window, 3 every window and 6 more than
       eight. 13 logs depend on the scan-out bit of ``V1``, 7 by the plant state before the
       session and 6 by the faulty capture before.
     - ``top_los_diag``
   * - Fail logs of 8 LOS groups of four members, one transition fault per member
     - 32 sessions, 144 entries, no mismatch, start skew 3 cycles in every group. 16 logs
       depend on the scan-out bit of ``V1``.
     - ``top_los_diag_group``
   * - Functional edges before the plant state was set in the diagnosis tests
     - 7 to 126 (own isolation delays), 103 to 107 (group members after GO)
     - ``top_los_diag``, ``top_los_diag_group``
   * - Trigger to release of the tested domain in a periodic in-run LOS test, L = 32, D = 1,
       S = 1, P = 64
     - 2,337 to 2,357 cycles over eight runs, within the in-run test time of each domain
       (2,305 to 4,096 cycles on domain 0). Scan 2,210 cycles in every run, as the formula
       gives.
     - ``top_los_inrun``
   * - Latency from ``abort_req`` to the endpoint in the abort tests, and the first cycle with
       the abort values
     - 7 cycles. The ports show the launch pulse and, from the next cycle, ``dom_clk_en``
       high and ``dom_scan_en`` low to the end of the session, in both tests.
     - ``top_los_abort_launch``, ``top_los_abort_capture``
   * - LOS wait cycles with the seed table held for 1,500 cycles
     - 1,512 over 24 patterns, the longest wait 1,468 cycles
     - ``top_los_late_seed``
   * - ``LAUNCH_SKIPS``, ``SCAN_EN_ONE_CYCLE``, and the code of a START over JTAG that breaks
       the launch rule
     - 4, 0x0000000B and 0x0006
     - ``top_los_skips``
   * - Plant check without the design, 7 transition runs of 4 patterns
     - Every unloaded bit equal to the model, 1 to 15 words changed by each run's fault
     - ``top_plant_check``
   * - Run times of the transition fault tests
     - 54.3 s, 24.3 s, 15.4 s and 12.4 s
     - ``top_los_tfaults300``, ``top_loc_tfaults100``, ``top_los_diag``,
       ``top_los_diag_group``
   * - Run times of the directed LOS tests
     - 4.3 s to 28.8 s, the longest ``top_los_inrun``
     - ``top_los_*``

The link loads are averages over the cycles in which every domain is between its third and its
last two patterns, as in `Top-Level Results`_. The host link load at S = 0 reached the 84.8% of
the design review's estimate, close to the 85% limit of every link.

LOS Limits
----------

* Transition faults are sampled among functional nets only, as the interface specification
  gives (Transition Faults, Fault Sample), so the scan path, the fan-out of scan enable and the
  nets found by the shift exposure filter are never given a transition fault.
* The transition campaigns run on the gate-level plant at ``L`` of 8. The sessions at ``L`` of
  32 use the behavioral chain model, which holds no transition fault.
* The host-to-node 0 load of the stall tests is checked against the 85% limit of every link and
  printed beside the estimate of the design review, not checked against the estimate.
* The abort tests place the abort from the latency of a first abort in the same test, and fail
  when the abort does not meet the launch or the capture cycle.
* The diagnosis tests check a session with more than eight failing windows by the rule of the
  interface specification (Register Fail Log), as ``top_diag_faults`` does.
* Eight LOS cases run on the synthesized netlist in ``make pnr`` (``top_los_after_loc``,
  ``top_los_group``, ``top_los_abort_launch``, ``top_los_abort_capture``, ``top_los_stall_s0``,
  ``top_los_late_seed``, ``top_los_diag`` and ``top_los_tfaults300``), with verdicts and measures
  equal to the RTL. The other LOS tests have not been tried there.
* The host link load of ``top_los_stall_s0`` (84.8%) lies 0.2 points under the 85% limit that the
  test checks, and the load changes with the simulator seed through the random memory latency.

Failing-Chain Capture
=====================

Failing-chain capture is tested at every level. The model gives the per-window chain parities
and failing-chain vectors, the cluster tests check the parity, the chain buffer and its waits in
one domain, a unit testbench drives the compare unit alone against its own model of the
chain buffer, the scheduler and register tests check the chain drain, the abort while no program
runs and the chain log against idealized neighbours, and the top-level tests drain the register
logs as software would against the model's failing windows and vectors. Bound checkers hold the
pairing and drain rules in every test that binds them, and one bounded proof covers the pairing
of the chain buffer with the fail FIFO across the sequencer and the compare unit.

Release 1.4 adds the tests, checkers, proof and mutant rows of this chapter. Their results
below come from the final run of `Release Runs`_.

Chain Parity in the Model
-------------------------

The reference model computes the parities from the observed unload bits, the bits that the
compactor sees after the static mask and the X-mask, apart from the compactor and MISR. The
functions added for chain capture are listed below.

.. list-table:: Chain capture functions of the model
   :header-rows: 1
   :widths: 38 62

   * - Function
     - Result
   * - ``chain_parities(t, cfg, seeds, static_mask, responses)``
     - Parity of every chain's observed unload bits per window, shape ``(windows, 512)``,
       restarted at every window in both window modes
   * - ``chain_words(parity)``
     - The eight 64-bit beats of a chain table entry, chain ``c`` at byte ``c/8`` bit
       ``c mod 8``
   * - ``failing_chains(good, bad)``
     - Failing-chain vector of every window, the XOR of the fault-free and faulty parities

The checks of these functions are the rows from Chain parity reference to Descriptor chain
fields and the row Transition chain vectors of `Model Checks`_. They run in
``cluster_model_checks``. ``dv/model/top_gen_chain.py`` writes the 24 top-level chain cases from
them (`Chain Case Lines`_). The cluster generator ``dv/tb/cluster/gen_cases.py`` computes the
parities of its own cases with a function of its own, written from the interface specification
(Failing-Chain Capture, Chain Parity).

Chain Tests in the Cluster
--------------------------

The cluster bench (`Cluster Bench`_) runs chain capture sessions with errors that it places on
the scan-out of chosen chains at chosen shift pulses, or with a stuck-at fault of the plant. In a
chain capture session it drains while the session runs, as soon as a STATUS shows a fail entry.
For each entry it reads ``EP_FAIL_HEAD0`` to ``EP_FAIL_HEAD3`` and the chain registers in four
READs of four words, and removes the entry. The entry must carry the chain flag and the model's
window, pattern and signature, and the vector must equal the faulty parity of its window. Every
failing window must be drained, a STATUS may never show more than 2 fail entries, and after the
last remove the chain registers and ``EP_BUFFERS.chain_count`` must read zero. In a session with
chain capture off every fail entry must have the flag clear and the chain registers must read
zero. The scan monitor and the signature checks of every cluster test apply.

A held session makes the bench withhold the removes once the chain buffer holds 2 entries. After
the time of two more windows the bench checks that ``EP_BUFFERS`` shows a chain count of 2, busy,
stall, a golden entry present and the compare unit busy, that ``EP_STATUS`` shows RUN with 2 fail
entries, and that the sequencer stands at a shift phase boundary. It then holds the removes for a
given time, during which no clock enable pulse and no low scan enable may appear, and drains.
With an abort the bench raises the abort line at the end of the hold, and then reads and removes
the entries that the abort left. With the isolation acknowledge held after START, it checks that
the fail head, the chain registers and the chain count read zero until the sequencer starts. The
tests are listed below. They are in ``dv/tb/cluster/tests.txt`` and run in ``make test``.

.. list-table:: Cluster chain tests
   :header-rows: 1
   :widths: 20 32 28 20

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``cluster_chain_loc``, ``cluster_chain_los``
     - The parity of every window at every ``L``, ``D`` and ``S`` of the test plan, in LOC and
       in LOS
     - A failing session with chain capture off, then for ``L`` of 1, 2, 31, 32 and 256 every
       ``D`` from 1 to 8 and ``S`` from 0 to 2 (120 sessions), W = 1, both window modes, up to
       3 statically masked chains. Most patterns carry one error, some two on one chain, some
       one on a masked chain or in the load-only phase 0. A fault-free chain session and a
       failing session with chain capture off end the test.
     - Every entry and vector as the model, flags clear and zero chain registers with capture
       off, no entry in the fault-free session
   * - ``cluster_chain_windows``
     - Parities of windows of several patterns, in both window modes and both launch modes
     - W of 2 to 4 and 100, errors in chosen windows, two errors on one chain in a window, one
       chain hit in the last pattern of a window and the first of the next, an unmasked X-prone
       chain, 40 masked chains with a zero mask PRPG seed, and a stuck-at fault. ``EP_CFG0``
       writes during a session, one that turns chain capture off among them.
     - Entries and vectors as the model, a zero vector for a cumulative window that fails
       without a chain error, ``RESP_BUSY`` and ``EP_CFG0`` unchanged
   * - ``cluster_chain_full``
     - A session whose chain buffer is full waits after the trailing settle, and no entry or
       vector is lost.
     - Five held sessions, removes withheld for 600 to 1,500 cycles, LOC and LOS, ``L`` of 2 to
       32, ``S`` of 0 to 2, W of 1 and 2, then an ordinary chain session
     - The held state above, no clock pulse in the hold, then every entry with its vector
   * - ``cluster_chain_after_abort``
     - Entries left by an abort stay until the next sequencer start, and the next session shows
       none of them.
     - Four held sessions aborted with a full chain buffer, 0, 1 or 2 entries removed after the
       abort, each followed by a chain session or a failing session with chain capture off,
       three of them with the isolation acknowledge held after START
     - Chain count and fail count after the abort, the left entries with their vectors, zero
       fields from START until the sequencer starts, then only the new session's entries

The cluster file list holds no checker, so in ``make test`` the chain checkers of the endpoint
and datapath run in the top-level tests. ``make coverage`` adds them to the cluster build.

Chain Buffer Unit Bench
-----------------------

The cover point ``c_chain_push_and_remove`` of ``jlb_cmp_chk`` asks for a chain buffer push and a
fail remove in one cycle, which the cluster and top-level benches reach only by chance.
``tb_cmp_chain`` (``dv/tb/cov_extra``) exists to hit it. It drives ``jlb_cmp`` alone, with
``jlb_cmp_chk`` bound, in the place of the sequencer and the endpoint, and checks the unit against
a queue and parity model of its own.

* Stimulus: 60 sessions of 3 to 14 windows, four in five with chain capture on at START, in
  either window mode, the chain capture input changed after START. Windows of 1 to 6 unload
  slots with random scan-out, no mask, a random mask or a sparse one, and idle cycles between
  the slots. A window ends only when every older window has been compared, as the sequencer
  holds a window-ending phase. Golden entries are random, or copied from the snapshot so that
  the window passes, and are held until popped. Fail removes come at random, most often in the
  cycle of a golden pop, some with a random index, and START often finds entries left.
* Check in every cycle: the fail count, head index and overflow, the chain count on both outputs
  (never above the chain buffer depth), the head's chain flag and the chain head vector against
  the model, whose vector of a window is the XOR of its scan-out bits outside the mask. The
  compare result must follow its pop by one cycle, every pop must have a window end, and no
  window of a chain capture session may be compared while the chain buffer is full. The test
  fails when no chain push met a remove in the same cycle.

Its two tests are in ``dv/tb/cov_extra/tests.txt`` and run in ``make test`` and
``make coverage``.

.. list-table:: Chain buffer unit tests
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Chain pushes with a remove in the same cycle
     - Chain pushes, cycles waiting for room
   * - ``cov_cmp_chain_1`` (seed 1)
     - 31 in ``make test``, 31 in ``make coverage``
     - 274 and 55 in ``make test``, 320 and 35 in ``make coverage``
   * - ``cov_cmp_chain_2`` (seed 2)
     - 40 in ``make test``, 28 in ``make coverage``
     - 299 and 96 in ``make test``, 290 and 47 in ``make coverage``

The counts differ between the two targets, which run the bench in different simulators.

Chain Drain in the Scheduler
----------------------------

``tb_sched`` and ``tb_sched_group`` (`Launch Rule in the Scheduler`_, `Group Sessions`_) run
``jlb_sched`` with its checker. Their endpoint models hold a fail FIFO whose entries can carry a
chain flag and a random vector, and answer the chain READs with it. The memory holds random chain
tables and can give an error response on a chosen beat or hold its bursts for a given latency.
A drain check follows the requests of each domain in order. Each entry must be read at
``EP_FAIL_HEAD0``, then for a flagged entry four READs of 4 words at ``EP_CHAIN0``, ``EP_CHAIN4``,
``EP_CHAIN8`` and ``EP_CHAIN12``, then removed with its index after its push. The push must
follow the completion of all four READs and the end of its table burst, and carry the table entry
XOR the endpoint's vector. Each table entry of a drained window must be read once, as one burst
of 8 beats. The tests are listed below. They are in ``dv/tb/sched_extra/tests.txt`` and run in
``make test``.

.. list-table:: Scheduler chain tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``sched_chain_drain``
     - Entries of windows 0, 3, 65, 70 and 299 of one session, two of them left at ENDED, beside
       a failing session with chain capture off. The table address has low bits set, which are
       ignored, and the table starts one entry below a 4 KB boundary. The drain check, one table
       read per entry, ``EP_CFG0`` with the chain capture bit of each descriptor, no table read
       for the session without it, FAIL for both and empty fail FIFOs.
   * - ``sched_chain_rdata_first``, ``sched_chain_table_first``
     - The chain READs complete more than 100 cycles before the table burst, or the burst ends
       more than 100 cycles before the READs. The drain check in both orders.
   * - ``sched_chain_slverr_run``, ``sched_chain_slverr_ended``
     - An error response on one beat of a table entry, during the run or after ENDED. The entry
       is logged with its flag clear and removed, the drain goes on, the verdict is the
       endpoint's FAIL, the next session passes and one read error is counted.
   * - ``sched_chain_abort_run``, ``sched_chain_abort_ended``
     - A software abort while the table read of an entry is held in the memory, after all four
       chain READs have completed. Nothing is pushed or removed, the entry stays in the
       endpoint, the verdict is ABORT (or the FAIL of a taken ENDED) and the program ABORTED.
       The next chain session on the domain is admitted only after the held burst has ended, and
       its entry gets its own vector.
   * - ``sched_chain_abort_sweep``, ``sched_chain_abort_sweep_ended``
     - A software abort placed one cycle later in each of 48 runs over the drain of one entry.
       The entry is pushed at most once, only whole and at most one cycle after the abort is
       taken. A program that had ended when the abort came has its entry pushed, and the sweep
       must see both outcomes.
   * - ``sched_chain_read_error_run``, ``sched_chain_read_error_ended``
     - A chain READ ends with ``link_error``. Nothing is pushed or removed, and the session
       reports ERROR during the run or keeps its FAIL after ENDED.
   * - ``sched_chain_memory_skip``
     - A MEMORY descriptor with the chain capture bit is skipped with ERROR and one skip pulse,
       sends nothing to the ring and reads no setup block, and the LOGIC descriptor after it
       passes with the bit in its ``EP_CFG0``.
   * - ``sched_abort_idle``
     - No program runs. ``abort_req`` while domain 2 is busy raises its abort line, and domain 1,
       busy while ``abort_req`` is still high, gets its line as well. Each line stays high until
       its endpoint is idle, and idle endpoints get none. The software abort then aborts a busy
       domain 3 and leaves a repair session that the scheduler admitted on domain 0 alone.
       Nothing is reported but the repair, and a program afterwards passes.
   * - ``sched_group_chain_member``
     - A group of four with chain capture, 40 windows. Members 0, 1 and 3 fail windows, with an
       error response on the table entry of the lowest member's own read, of member 1 before its
       ENDED and of member 3 after it. Each member drains on its own channel with the group's
       table, the entries with a table error are logged with the flag clear, no member ends
       early, three read errors are counted, the group tables are read once, and the lowest
       member's table read lies among the group's seed reads.

Register Chain Log
------------------

``regs_chain_log`` (``tb_regs``, `Register Block`_) drives the scheduler's fail entry and vector
into ``jlb_regs`` and checks every read of ``FAIL_LOG0`` to ``FAIL_LOG3``, ``CHAIN_LOG0`` to
``CHAIN_LOG15``, ``CHAIN_STATUS`` and the interrupt registers against a queue model of both logs
that applies the decision of the interface specification (Failing-Chain Capture, Register Chain
Log). Its steps are listed below.

.. list-table:: Steps of regs_chain_log
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Stimulus and check
   * - Mixed entries
     - Flagged and unflagged entries give four vectors in the order of their entries.
   * - Fail log full
     - Two flagged entries arrive on a full fail log with room in the chain log. Both are dropped
       with their vectors, and an entry after a pop is kept with its own vector.
   * - Chain log full
     - Flagged entries arrive on a full chain log with room in the fail log. They are logged with
       CHAIN clear and set ``CHAIN_STATUS.OVERFLOW`` and ``INT_STATUS.CHAIN_OVERFLOW``, which
       raises ``irq`` when enabled. ``INT_CLEAR`` of bit 8 acts only with byte 1 strobed, and
       ``INT_ENABLE`` bit 8 raises no parity error.
   * - Overflow until empty
     - A vector is kept after one pop, and OVERFLOW stays until the chain log is empty.
   * - Writes
     - A write of ``CHAIN_LOG5`` or ``CHAIN_STATUS`` answers PSLVERR.
   * - Pop in the arrival cycle
     - ``FAIL_POP`` in the cycle of a flagged arrival on a full fail log, on a full chain log, and
       on both full logs with a flagged head (the vector is kept) and with an unflagged head (the
       vector is dropped).
   * - Reset
     - ``rst_n`` for three cycles in mid traffic, and ``CHAIN_STATUS`` read in the first cycle
       after it.
   * - Random traffic
     - 600 cycles of random arrivals against 200 random pops and reads.

Top-Level Chain Bench
---------------------

The top-level tests of failing-chain capture run diagnosis sessions with chain capture on and
read the register fail log and chain log as software would. Every fail entry, chain flag and
vector is compared with the failing windows of the reference model, and nothing else may be
logged. The cases come from ``dv/model/top_gen_chain.py``, called by ``dv/tb/top/gen.sh``, and
the bench part is ``dv/tb/top/tb_top_chain.svh``.

Chain Case Lines
----------------

A chain case gives one ``chain_table`` line per descriptor with chain capture (descriptor,
member mask, table address, windows) beside the region line of its table. In the expectations
every failing window of a chain capture session is a ``faillog`` line behind the session line
of its domain, followed by two ``chainvec`` lines with the failing-chain vector and two
``chainraw`` lines with the faulty parity that ``EP_CHAIN0`` to ``EP_CHAIN15`` show. An entry
without ``chainvec`` lines is expected with its chain flag clear. The other keys select a flow
or a stimulus and are listed below.

.. list-table:: Chain case keys
   :header-rows: 1
   :widths: 22 78

   * - Key
     - Effect in the bench
   * - ``chain_slverr``
     - SLVERR on every beat of a range of table entries. With ``when`` 1 the memory holds the
       burst until a given number of cycles after the domain's release, so it lands after ENDED.
   * - ``chain_inject``
     - ``INJECT`` armed so that the next READ to the domain is a given chain READ of a given
       entry.
   * - ``chain_abort``
     - An abort during a drain, while the sequencer waits for the chain buffer, or of an
       undrained session started over JTAG.
   * - ``chain_program``
     - Base and expected result of each program of a flow that runs two.
   * - ``chain_log_full``
     - The full-log flow, with the domains of the capture-off sessions and the chain session.
   * - ``chain_reset``
     - One reset alone in mid drain: kind, domain, removes before it and cycles held.
   * - ``chain_xdrive``
     - A known random source value in one pattern of the domain's first session, zero elsewhere
       in it.
   * - ``chain_plant_fault``
     - A flop of the behavioral chain plant that captures its inverse, for one session.
   * - ``chain_stalls``
     - Wait cycles the domain must show, so that its chain buffer was seen full.
   * - ``tester_cfg``, ``tester_mask``, ``tester_seed``, ``tester_golden``, ``tester_fail``
     - The session that the bench runs over JTAG, and its failing windows.
   * - ``chain_int``
     - ``INT_STATUS`` bit 8 at the end.

Chain Checks
------------

From the program start the drain reads ``FAIL_LOG0`` to ``FAIL_LOG3``, then ``CHAIN_LOG0`` to
``CHAIN_LOG15`` when CHAIN is set, then ``CHAIN_STATUS``, and writes ``FAIL_POP``. It takes about
60 cycles an entry. An entry is matched to the oldest open session of its domain and must equal
the next failing window of that session in window, last pattern, signature and flag, and a
flagged entry must carry exactly the model's vector. ``CHAIN_STATUS`` must show a LEVEL of 4 at
most, at least 1 under a flagged head, and no OVERFLOW outside the full-log flow. Once a session
has been reported and the log has been read empty, every one of its entries must have arrived.
At the end ``CHAIN_STATUS`` and ``CHAIN_LOG0`` to ``CHAIN_LOG15`` must read zero and bit 8 of
``INT_STATUS`` must be as the case gives. The end check of the fail log in the other tests is
skipped here, because the drain has already compared the log.

Monitors on the ring and the memory count the drain's traffic. Every chain READ on the host
link must ask for 4 words at ``EP_CHAIN0``, ``EP_CHAIN4``, ``EP_CHAIN8`` or ``EP_CHAIN12``, and
where every session logs all its entries each drained entry must cause exactly four. Every
chain table read must be a burst of 8 beats at an entry start, at a failing window of a member
of the table, and there must be exactly one per drained entry. A fault-free case therefore reads
no table and sends no chain READ. The CRC of every request on the host link is recomputed, so
the test of a CRC error knows which request was corrupted and that the next READ was its
resend. An SLVERR case must count 8 error beats per read of the entry, see the same count in
``AXI_ERRORS`` and meet the timing it asks for.

The memory model has a gate for these tests. Bursts of a gated address range wait at the head of
its queue until the bench gives a credit, and then return one beat per cycle, so the arrival of
a drained entry at the register block follows a known number of cycles after the credit.

Top-Level Chain Tests
---------------------

The tests are listed below. They are in ``dv/tb/top/tests.txt`` and run in ``make test``.

.. list-table:: Failing-chain capture tests
   :header-rows: 1
   :widths: 18 28 32 22

   * - Test
     - Checks
     - Stimulus
     - Checker
   * - ``top_chain_faults_sa``, ``top_chain_faults_los``
     - Every failing window of a diagnosis session is logged with the model's vector.
     - 40 sessions one at a time, P = 16, W = 1 in reset mode, one sampled stuck-at fault each,
       and 40 LOS sessions with one transition fault each
     - Drain, verdicts, table reads and chain READs per entry
   * - ``top_chain_link_s0``, ``top_chain_link_s2``, ``top_chain_link_los_s0``,
       ``top_chain_link_los_s2``
     - Capture on costs nothing on a fault-free plant.
     - Four domains, L = 32, D = 1, R = 1, W = 1, S of 0 and 2, LOC and LOS, capture on, then
       the same sessions with capture off
     - Zero reseed stalls, every window PASS on the model's goldens in both runs, no table read
       and no chain READ, the load of every link over the capture-on sessions against 85% at
       S = 0 and 75% at S = 2 in LOC and 85% in LOS, and the node 3 to host figure in LOS
   * - ``top_chain_every_s0``, ``top_chain_every_s2``
     - A session whose chain buffer fills waits, and no snapshot is overwritten.
     - A chain plant flop that fails every window, L = 32, D = 1, W = 1, S of 0 and 2, beside a
       fault-free domain
     - Every window logged with its vector, FAIL, wait cycles seen
   * - ``top_chain_last_pattern``
     - A window that fails on the last pattern is logged with its vector.
     - Cumulative W = 3 failing only in its last window, and W = 1 failing in windows 2 and 7
     - Drain
   * - ``top_chain_xprone``
     - An unmasked X-prone chain is flagged and no other chain is.
     - A known random value in pattern 4 with one X-prone chain unmasked, then all masked
     - Vector of window 4 the X-prone chain only, then PASS
   * - ``top_chain_crc_read``
     - A CRC error on a chain READ is retried and the entry logged once with its vector.
     - ``INJECT`` on the third chain READ of the second entry
     - Exactly that READ corrupted and resent, ``LINK_ERRORS`` 0, drain
   * - ``top_chain_slverr_run``, ``top_chain_slverr_ended``, ``top_chain_slverr_group``
     - An AXI error on a chain table read changes no verdict and ends no session.
     - SLVERR on one entry while the domain is isolated, after ENDED (held 200 cycles past the
       release), and in a group of three
     - Verdicts of the model, the entry logged with its flag clear and zero CHAIN_LOG, 8 error
       beats in ``AXI_ERRORS``
   * - ``top_chain_abort_drain``, ``top_chain_abort_wait``
     - An abort leaves the chain buffer entries in place, and the next START empties it.
     - ``abort_req`` with a chain READ outstanding and the sequencer waiting, or
       ``CTRL.SW_ABORT`` with the table reads held in the memory, then a second program with the
       same faulty session
     - ABORT, a prefix of the entries logged, ``EP_BUFFERS.chain_count`` 2 and the head's parity
       over JTAG, held beats back before the next START, then every entry with its own vector
   * - ``top_chain_log_full``
     - A vector is kept only with its entry.
     - Capture-off sessions fill the fail log, then a chain session failing every window whose
       table reads the bench releases one by one
     - Dropped entries keep no vector, ``FAIL_POP`` in the arrival cycle with a head without and
       with a vector, chain log full with room in the fail log, OVERFLOW and ``INT_STATUS``
       bit 8, every kept vector its own entry's
   * - ``top_chain_group_fault``
     - Only the faulty member of a group logs entries and vectors.
     - Group {0,1,2,3} with a fault in member 2, then the descriptor alone on member 2
     - Drain, group checks
   * - ``top_chain_jtag``
     - A tester reads and removes chain entries over ring access.
     - Unlock, then a chain session on domain 0 configured, fed and drained over JTAG with no
       program running, then a program
     - Every head, flag and ``EP_CHAIN`` parity against the model, ENDED with FAIL, empty fail
       FIFO, nothing in the register log
   * - ``top_chain_jtag_abort``
     - ``abort_req`` with no program running ends a session the scheduler did not admit.
     - The same session never drained until its chain buffer is full, then ``abort_req``
     - Reset and release, ``EP_STATUS`` with the tester's tag, ENDED and ABORT, ``STATUS.BUSY``,
       ``STATUS.ABORTING`` and ``VERDICT`` unchanged, no report, then a program that runs
   * - ``top_chain_reset_rst``, ``top_chain_reset_por``, ``top_chain_reset_trst``,
       ``top_chain_reset_power``
     - Each reset alone in mid drain gives the outcome of the specification.
     - The reset asserted with a chain READ outstanding after two removes, held 400 cycles,
       beside long sessions on the other domains
     - Port values during the reset, an APB read or a TAP scan in the first cycle after it, the
       logs cleared by ``rst_n`` and ``por_n``, recovery of isolated domains, SYNC first, then
       the rerun or the rest of the program with every entry and vector

Chain Checkers
--------------

The assertions that chain capture adds to the bound checkers are listed below. The top-level tests
bind every checker, the scheduler and register tests bind ``jlb_sched_chk`` and ``jlb_regs_chk``,
``tb_cmp_chain`` binds ``jlb_cmp_chk``, and ``make coverage`` adds the endpoint and datapath
checkers to the cluster build. ``jlb_dp_chk`` is new and is bound into ``jlb_dp``
(``rtl/chk/dp_chk.f``), where it sees the sequencer and the compare unit together.

.. list-table:: Chain capture assertions
   :header-rows: 1
   :widths: 18 30 52

   * - Checker
     - Assertion
     - Check
   * - ``jlb_cmp_chk``
     - ``a_chain_head_flag``
     - The fail head has the chain flag exactly when the chain buffer is not empty.
   * - ``jlb_cmp_chk``
     - ``a_chain_count_paired``
     - In a chain capture session the chain buffer holds as many entries as the fail FIFO, and
       in any other session none.
   * - ``jlb_cmp_chk``
     - ``a_chain_push_with_fail``, ``a_chain_remove_with_fail``
     - A failing window of a chain capture session finds room in the chain buffer, and a fail
       remove in such a session removes a flagged head with its chain entry.
   * - ``jlb_cmp_chk``
     - ``a_chain_head_zero_when_empty``
     - ``cmp_ep_chain_head`` is zero while the chain buffer is empty.
   * - ``jlb_cmp_chk``
     - ``a_chain_no_compare_when_full``
     - No window compare of a chain capture session while the chain buffer is full.
   * - ``jlb_cmp_chk``
     - ``a_chain_empty_after_start``
     - The chain buffer is empty and the head flag clear in the cycle after START.
   * - ``jlb_cmp_chk``
     - ``a_chain_vector``
     - A reference parity of each window, formed from the unit's scan-out and mask inputs, feeds
       a two-entry copy of the chain buffer. The count and the head must equal the copy's.
   * - ``jlb_cmp_chk``
     - ``a_no_unload_after_abort``
     - No unload slot reaches the compare unit in the cycle after an abort (`Abort Unload
       Rule`_).
   * - ``jlb_dp_chk``
     - ``a_one_window_waiting``, ``a_older_window_compared``, ``a_pop_with_window``
     - At a window end at most one older window waits for its compare, and that window is
       compared in the same cycle or the next, before its snapshot could be overwritten. A golden
       pop always has a window on its way.
   * - ``jlb_seq_chk``
     - ``a_held_snapshot``
     - A window-ending phase that starts while an older window waits needs that window's golden
       entry and, in a chain capture session, fewer than 2 chain buffer entries.
   * - ``jlb_ep_regs_chk``
     - ``a_chain_word``, ``a_chain_zero_without_vector``, ``a_chain_read_code``
     - A READ of ``EP_CHAIN0`` to ``EP_CHAIN15`` returns the words of the chain buffer head while
       the fail head has a vector, zero otherwise, and ``RESP_OK``.
   * - ``jlb_ep_regs_chk``
     - ``a_fail_head_chain_flag``, ``a_memory_head_no_chain``, ``a_chain_count_field``
     - ``EP_FAIL_HEAD0[28]`` and ``EP_BUFFERS[21:20]`` follow the chain buffer, both zero from an
       accepted START until the sequencer starts, and the flag is never set for a memory head.
   * - ``jlb_ep_regs_chk``
     - ``a_cfg_busy_in_session``
     - A write of ``EP_CFG0`` to ``EP_CFG2`` during a session is answered ``RESP_BUSY``.
   * - ``jlb_sched_chk``
     - ``a_chain_flag_after_head``, ``a_chain_push_after_all``, ``a_chain_vector``
     - A flagged entry is pushed only after a flagged head READ, once its 8 table beats and its
       four chain READs are in, with the table entry XOR the chain registers as its vector.
   * - ``jlb_sched_chk``
     - ``a_chain_error_flag_clear``, ``a_chain_error_no_session_error``,
       ``a_chain_error_no_group_error``
     - An entry is pushed with the flag clear exactly when its table read had an error beat,
       and that error raises neither the session error nor the group fetch error.
   * - ``jlb_sched_chk``
     - ``a_chain_no_push_after_stop``, ``a_remove_after_push``
     - Nothing is pushed after an abort or a failed chain READ stopped the drain, and no entry is
       removed before it was pushed.
   * - ``jlb_sched_chk``
     - ``a_admit_memory_launch_clear``
     - No MEMORY descriptor is admitted with the launch or chain capture bit.
   * - ``jlb_sched_chk``
     - ``a_idle_abort_raise``, ``a_idle_abort_hold``, ``a_idle_abort_fall``,
       ``a_idle_abort_line``
     - An abort line while no program runs rises only for an endpoint busy with a session that
       the scheduler did not admit (no repair), stays high until the endpoint and its channel are
       idle, falls then, and reaches the endpoint port.
   * - ``jlb_regs_chk``
     - ``a_entry_taken``, ``a_vector_kept``, ``a_vector_with_entry``, ``a_stored_flag``
     - An arriving entry is taken when the fail log has room, a pop included, and its vector is
       kept when it is flagged and the chain log has room, a pop of a flagged head included. A
       vector is kept only with its entry, and the stored flag records the decision.
   * - ``jlb_regs_chk``
     - ``a_chain_level_flagged``, ``a_chain_level_step``
     - The chain log level equals the flagged entries in the fail log and moves only by kept
       vectors and pops of flagged heads.
   * - ``jlb_regs_chk``
     - ``a_chain_overflow_set``, ``a_chain_overflow_until_empty``
     - A dropped vector sets ``CHAIN_STATUS.OVERFLOW`` and ``INT_STATUS`` bit 8, and OVERFLOW
       stays set until the chain log is emptied.

Chain Cover Points
------------------

Chain capture adds 27 cover points to the checkers, listed below. They are not among the 254
points of release 1.3. In the final run of ``make coverage`` on release 1.4 all 27 were hit,
``c_chain_push_and_remove`` of ``jlb_cmp_chk`` 59 times, of which ``tb_cmp_chain`` counts 31 and 28
in its two tests (`Chain Buffer Unit Bench`_, `Coverage Results`_).

.. list-table:: Chain capture cover points
   :header-rows: 1
   :widths: 18 40 42

   * - Checker
     - Points
     - Covers
   * - ``jlb_cmp_chk``
     - ``c_chain_push``, ``c_chain_remove``, ``c_chain_push_and_remove``
     - A chain buffer push, a remove, and both in one cycle
   * - ``jlb_cmp_chk``
     - ``c_chain_full_wait``, ``c_chain_start_clear``, ``c_chain_abort_full``
     - A compare waiting on a full chain buffer with its golden entry present, a START that
       empties a non-empty chain buffer, and an abort with the chain buffer full
   * - ``jlb_cmp_chk``
     - ``c_abort_in_unload``
     - An abort in an unload slot
   * - ``jlb_dp_chk``
     - ``c_window_end_older_waiting``, ``c_chain_window_end_one_free``
     - A window end while an older window waits, and the same in a chain capture session with
       one chain buffer entry used
   * - ``jlb_seq_chk``
     - ``c_chain_stall``
     - A sequencer wait for a full chain buffer with the seed present
   * - ``jlb_ep_regs_chk``
     - ``c_chain_read_vector``, ``c_chain_read_four``, ``c_chain_count_two``
     - A read of a non-zero vector, a READ of four chain words, and a chain count of 2
   * - ``jlb_sched_chk``
     - ``c_chain_push``, ``c_chain_push_member``
     - A flagged push, and one of a group member
   * - ``jlb_sched_chk``
     - ``c_chain_table_error_push``, ``c_chain_table_error_push_member``
     - An entry pushed after a table read error, alone and in a group
   * - ``jlb_sched_chk``
     - ``c_chain_stop_in_drain``, ``c_chain_rdata_before_table``, ``c_chain_table_before_rdata``
     - A drain stopped with an entry open, and the chain READs or the table beats in last
   * - ``jlb_sched_chk``
     - ``c_chain_skip_memory``
     - A MEMORY descriptor skipped for its chain capture bit alone
   * - ``jlb_sched_chk``
     - ``c_idle_abort_line``, ``c_idle_abort_software``
     - An abort line raised while no program runs, and one raised by the software abort
   * - ``jlb_regs_chk``
     - ``c_fail_push_pop_full``, ``c_chain_push_pop_full``
     - An entry taken with a pop on a full fail log, and a vector kept with a pop on a full
       chain log
   * - ``jlb_regs_chk``
     - ``c_vector_dropped``, ``c_entry_dropped_with_vector``
     - A vector dropped on a full chain log, and a flagged entry dropped on a full fail log

Chain Pairing Proof
-------------------

``chain_pairing`` (``dv/formal/chain``) proves ``jlb_seq`` and ``jlb_cmp`` together, as
``jlb_dp`` connects them, with the compare unit's compactor, MISR, fail FIFO and chain block. It
shows that the chain buffer stays paired with the fail FIFO, that every chain buffer entry holds
the parity of its window, and that no signature snapshot is overwritten while an older window
waits for its compare. The harness holds the properties as immediate assertions, and the proof is
a bounded model check with ``smtbmc`` and bitwuzla to depth 32. The harness constrains the inputs
as follows.

* Reset is asserted in the first cycle only.
* Only chains 0 and 1 carry data. Their scan-out and mask bits are free in every cycle, and every
  other chain is masked and reads 0, so the rest of the 512-bit datapath folds to constants. The
  pairing does not depend on the data.
* ``L`` of 1 to 3, ``D`` of 1 or 2, ``S`` of 0 to 2, up to four patterns, windows of one or two
  patterns, a reseed every one or two patterns, both launch modes and both window modes, with
  chain capture on or off. The configuration holds from START until both units are idle again.
* START comes only after both units have been idle for three cycles and never with an abort, as
  the endpoint waits for the drain and the domain's reset in between.
* A golden entry stays present and unchanged until it is popped or the session is aborted.
  Seeds, goldens, removes with any index, START and abort are otherwise free.

Depth 32 holds a session that fills the chain buffer and holds a later window for a remove at
the shortest LOS setting, which the ``.sby`` file puts at step 18, and the first window compare of
a chain capture session at the longest setting (``L`` of 3, ``D`` of 2, ``S`` of 2 in LOC, 12
cycles a pattern), at step 27. The properties and their concurrent forms are listed below.

.. list-table:: Chain pairing properties
   :header-rows: 1
   :widths: 30 40 30

   * - Property
     - Statement
     - Concurrent form
   * - ``a_chain_head_flag``
     - The fail head has the chain flag exactly when the chain buffer is not empty.
     - ``a_chain_head_flag``
   * - ``a_chain_count_paired``, ``a_chain_no_overflow``
     - In a chain capture session the chain count equals the fail count and the fail FIFO never
       overflows. In any other session the chain buffer is empty.
     - ``a_chain_count_paired``, from which the overflow rule follows
   * - ``a_chain_count_outputs``
     - ``cmp_seq_chain_count`` equals ``cmp_ep_chain_count``.
     - None. ``jlb_cmp`` drives both from one count.
   * - ``a_chain_push_paired``, ``a_chain_pop_paired``, ``a_chain_push_with_room``
     - The chain buffer is pushed and popped exactly with the fail FIFO in a chain capture
       session, and a push always finds room.
     - ``a_chain_push_with_fail``, ``a_chain_remove_with_fail``
   * - ``a_chain_model_count``, ``a_chain_head_vector``
     - The chain buffer holds the harness's count, and its head equals the parity of its window
       as the harness computes it from the unit's inputs, zero when empty.
     - ``a_chain_vector``, ``a_chain_head_zero_when_empty``
   * - ``a_chain_no_compare_when_full``
     - No compare of a chain capture session while the chain buffer holds 2 entries.
     - ``a_chain_no_compare_when_full``
   * - ``a_snapshot_not_overwritten``, ``a_one_window_waiting``, ``a_older_window_compared``
     - No snapshot is written while one waits for its compare, at most one older window waits
       at a window end, and it is compared in time.
     - ``a_snapshot_not_overwritten`` of ``jlb_cmp_chk``, the same names in ``jlb_dp_chk``, and
       ``a_held_snapshot`` of ``jlb_seq_chk``
   * - ``a_chain_empty_after_start``
     - In the cycle after START the chain buffer is empty, the head flag clear and the head zero.
     - ``a_chain_empty_after_start``
   * - ``a_no_unload_after_abort``
     - No unload slot in the cycle after an abort.
     - ``a_no_unload_after_abort``

The harness also holds seven cover statements, among them a compare waiting on a full chain
buffer, a sequencer wait for it, and a compare at the longest setting. ``make formal`` runs the
proof in bounded mode, which does not check them. In a cover run during development the wait on a
full chain buffer was reached by step 18. That run is not committed.

Four faults planted in copies of the RTL each failed the proof: the sequencer without the chain
room condition of the held-snapshot rule, the golden pop without the chain room gate, a START that
does not empty the chain buffer, and a parity register that is never overwritten at the first
unload of a window. The copies are not committed. During development the proof passed at depth
32 in about 4 minutes. In the final run of ``make formal`` it passed at depth 32 in 153 s, four
proofs at a time beside the other targets of ``bash .ci/run``, which run at a lower priority.

Abort Unload Rule
-----------------

The interface specification gives that no unload slot is passed on from the cycle of an abort,
so that no bit of an aborted pattern reaches the MISR or the chain parity. The domain ports of the
cluster bench cannot show it. ``a_no_unload_after_abort`` of ``jlb_cmp_chk`` checks it at the
inputs of the compare unit in every test that binds the checker, and ``chain_pairing`` proves it
to depth 32. In a copy of ``jlb_seq.sv`` with ``& ~ep_seq_abort`` dropped from the unload stage
(``unload_dom_q``), the assertion fired in ``top_abort_shift``. The copy is not committed.

Chain Mutants
-------------

The sixth draw added ten rows over the lines that failing-chain capture adds or changes, five
control and five data lines, eight in the scheduler folder (one of them in the register fail
log) and two in the datapath. The rows were committed with their tests before any of them was
run. They are listed below with their results in the release run of ``make mutants``. Eight
rows are killed by their tests. M66 is proved equivalent (`Equivalence Proofs`_), and M67 is
waived in ``dv/mutants_waived.txt``: every admission clears the drain's active flag before a
chain READ can be sent, and no chain READ completion reaches the drain before the first
admission, so no test can tell the fault from the design.

.. list-table:: Chain capture draw
   :header-rows: 1
   :widths: 8 46 24 22

   * - Id
     - Fault
     - Test
     - Result
   * - M61
     - The drain leaves the remove state on any sent packet but the remove
       (``jlb_sched_drain.sv``, control)
     - ``sched_chain_drain``
     - Killed by ``sched_chain_drain``
   * - M62
     - The register fail log shows a valid head only while it is empty (``jlb_regs_faillog.sv``,
       control)
     - ``regs_chain_log``
     - Killed by ``regs_chain_log``
   * - M63
     - The sequencer counts a chain buffer of 2 entries as having room (``jlb_seq.sv``,
       control)
     - ``cluster_chain_full``
     - Killed by ``cluster_chain_full``
   * - M64
     - The count of owed table beats is cleared in every cycle out of reset
       (``jlb_sched_drain.sv``, control)
     - ``sched_chain_drain``
     - Killed by ``sched_chain_drain``
   * - M65
     - A context starts a fail head READ when the drain is idle or an entry is pending, not both
       (``jlb_sched_ctx.sv``, control)
     - ``sched_chain_drain``
     - Killed by ``sched_chain_drain``
   * - M66
     - The word loop of the mask buffer runs one word past its end (``jlb_sched_ctx_fetch.sv``,
       data)
     - ``sched_chain_drain``
     - Proved equivalent
   * - M67
     - The drain's active flag resets to 1 (``jlb_sched_drain.sv``, data)
     - ``sched_chain_drain``
     - Waived
   * - M68
     - The vector clear pulse is given when a chain drain ends or stops (``jlb_sched_drain.sv``,
       data)
     - ``sched_chain_drain``
     - Killed by ``sched_chain_drain``
   * - M69
     - A chain buffer push does not raise the count (``jlb_cmp_chain.sv``, data)
     - ``cluster_chain_full``
     - Killed by ``cluster_chain_full``
   * - M70
     - The context's fetch requests only while a table and the chain drain both want one
       (``jlb_sched_ctx_fetch.sv``, data)
     - ``sched_chain_drain``
     - Killed by ``sched_chain_drain``

Chain Results
-------------

The figures below come from the release run of ``make test``. The wait figures of the two
``top_chain_every`` tests are the wait cycles that the bench counts on the faulty domain.

.. list-table:: Failing-chain capture results (make test)
   :header-rows: 1
   :widths: 44 32 24

   * - Quantity
     - Value
     - Test
   * - Entries logged with the model's vector, 40 stuck-at and 40 transition faults
     - 358 of 358 and 112 of 112, one table read and four chain READs each
     - ``top_chain_faults_sa``, ``top_chain_faults_los``
   * - Reseed stall cycles, four domains at L = 32, D = 1, R = 1, W = 1, capture on (target 0)
     - 0 at S = 0 and at S = 2, in LOC and in LOS
     - ``top_chain_link_s0``, ``top_chain_link_s2``, ``top_chain_link_los_s0``,
       ``top_chain_link_los_s2``
   * - Host link and node 3 to host load in the same runs, LOC (85% at S = 0, 75% at S = 2)
     - 82.4% and 63.2% at S = 0, 73.4% and 59.5% at S = 2
     - ``top_chain_link_s0``, ``top_chain_link_s2``
   * - Host link and node 3 to host load in the same runs, LOS (85%, and node 3 to host at most
       72.7% at S = 0 and 68.6% at S = 2)
     - 84.8% and 56.7% at S = 0, 79.9% and 65.5% at S = 2, pattern time 33 and 35 cycles
     - ``top_chain_link_los_s0``, ``top_chain_link_los_s2``
   * - Chain parity of every window in the cluster, 121 chain capture sessions in each launch
       mode (the 120 settings of the test plan and a fault-free session)
     - 249 vectors in LOC and 288 in LOS, each equal to the model's
     - ``cluster_chain_loc``, ``cluster_chain_los``
   * - Wait of a pattern on a full chain buffer, every window failing, L = 32, D = 1
     - At most 152 cycles, 2,357 in all over 24 patterns (S = 0). At most 124 cycles, 2,225 in
       all (S = 2)
     - ``top_chain_every_s0``, ``top_chain_every_s2``
   * - Delay from the release of a held table read to the arrival at the register block
     - 13 cycles, the same on both measured entries, and both pops met their arrival cycle
     - ``top_chain_log_full``

Chain Limits
------------

* The chain cases in LOS give ``los_session`` lines, so the LOS monitor follows their
  sessions. In a run during development they had none, and ``top_chain_link_los_s0``,
  ``top_chain_link_los_s2`` and ``top_chain_faults_los`` failed for that reason alone. All three
  pass in the release run (`Chain Results`_).
* ``top_chain_link_los_s0`` measures a host link load of 84.8%, 0.2 points under the 85% limit
  that it checks, as ``top_los_stall_s0`` does.
* On a design without the chain capture RTL each test fails at its first chain check, an entry
  without its vector or a read of a chain register answered with PSLVERR.
* The full-log flow hits the arrival cycle by a delay it measures on two earlier entries, and
  fails when the pop misses. It reads the arrival from the scheduler's internal fail log push,
  so ``top_chain_log_full`` cannot run at gate level.
* The abort during a drain waits for a chain READ outstanding while the sequencer waits. The
  bench then reads ``EP_BUFFERS`` over JTAG and fails unless both chain entries were still
  there.
* A session error that arrives in the cycle of a flagged push can still let that push through,
  because the error reaches the drain one cycle later through the abort state. A program abort
  stops the push in the same cycle.
* ``chain_pairing`` is bounded at depth 32, with two chains carrying data and the endpoint's
  behaviour assumed. The endpoint's side of the pairing rests on ``jlb_ep_regs_chk`` and the
  tests.
* That ``jlb_cmp`` with chain capture off equals its release 1.3 form was not proved unbounded.
  That proof was undecided after 20 minutes, a bounded check to depth 20 passed, and ``jlb_seq``
  was proved equal unbounded. None of these runs is committed.
* No test sees a chain table request withdrawn in favour of a seed or golden request.
* The drain's active condition on the chain register data (``rdata_take`` in
  ``jlb_sched_drain``) is redundant, because data that arrives late cannot reach a push.
* The cluster generator computes the parities with a function of its own, and no committed check
  compares it with ``chain_parities`` of the model.

Protocol Model Check
====================

Models
------

The replay protocol and the group protocol of the scan network were model-checked in Murphi
before their RTL was written, and the host's group window was checked cycle by cycle against
its RTL. The four models are kept
in ``model/``. ``make model`` runs them through ``model/run.sh``, which
makes each variant by replacing constants of a model, generates the checkers with rumur, compiles
them with ``-O2 -mcx16``, runs each on two threads and fails on any error. The target runs
outside CI. What the models found and the decisions taken are part of the interface
specification, sections Protocol Findings and Decisions and Group Protocol Findings.

``snet_replay.m`` models the messages. It holds one host window to one destination, the endpoint
with the receive rules of the interface specification, and an in-order link in each direction.
The link can lose any request, deliver it with a bad CRC, or drop any response (a response with a
bad CRC is dropped by the host). Requests are WRITE and READ, chosen freely. A WRITE stores its
request number in the endpoint's one register and a READ returns the register. The host has the
response timeout, the attempt limit and SYNC, and it fires timeouts only when nothing is in
flight. Idle fields (empty window slots, empty link and queue slots) are undefined.

``snet_host_pipe.m`` models the host's builder and one window cycle by cycle, with the same
tables, pointers and checks as the RTL: selection in the idle or trailer cycle, the header cycle
one cycle later, the window's slot table, head, tail and resend pointers, acknowledgement,
retirement, give-up, flush and SYNC state. Responses, timeouts, channel requests and the power
input are free inputs in every cycle, so the model covers any behaviour of the ring and the
endpoint.

``snet_group.m`` models the group messages. It holds the group window with the mask and
acknowledgement bits of each entry, the count of each member after a GSYNC, the synchronized mask
and the GSYNC barrier, the window of destination 0, and two member endpoints with both expected
values. The links run from the host to node 0, from node 0 to node 1 and from each member to the
host. Node 0 delivers a group packet to its endpoint and passes it on when member 1 is in the
mask. Each member's copy of a request can arrive with a bad CRC, and any request or response can
be lost. The group channel offers requests with a free mask of one or two members, so members
are dropped and named again. Another group can move the shared space once, between group
requests, by 1, 2, 7, 8, 14 or 15. A power loss resets one member's endpoint in one step while
packets stay on the ring, and the host fails the group window and, for member 0, its destination
window. Timeouts fire only when nothing is in flight, and the wait of G-2 ends once every packet
sent before its event has arrived and every response sent before then has returned. The
switches ``SyncedOnly`` and ``RingDrain`` hold the fixes of G-1 and G-2, and
``snet_group_power`` with either set to false gives that finding's counterexample. The four
variants are listed below.

.. list-table:: Group model variants
   :header-rows: 1
   :widths: 26 74

   * - Variant
     - Contents
   * - ``snet_group_two``
     - Two group requests, two groups over the shared space, no power loss
   * - ``snet_group_power``
     - One group request with the host's group ``seq`` starting at 14, two groups, one power
       loss of either member
   * - ``snet_group_dest``
     - One group request beside two WRITEs on member 0's own channel, starting at ``seq`` 0 or
       15, with NACK and STATUS carrying both acknowledgements
   * - ``snet_group_dest_power``
     - As ``snet_group_dest`` with one WRITE and one power loss of either member

``snet_host_group.m`` models the host's builder and two of its windows cycle by cycle, the window
of destination 0 and the group window, with the two member endpoints and the links of
``snet_group.m``. The host follows the RTL. The builder selects in the idle or trailer cycle,
resends first, each round-robin over the two windows, and checks the selection again in the
header cycle. Each window holds its slot table, head, tail and resend pointers, attempt counts,
retirement, give-up, flush and SYNC state, and a replay buffer with its write pointer, free count
and the pointer and length of each entry. The group window adds the mask and the acknowledging
members of each entry, the live flags, the count of each member after a GSYNC and the ``seq`` of
the last GSYNC. The host adds the synchronized mask, the rejection of a READ, an empty mask or a
powered-down member, and the quiet times with the registered power inputs. Each payload word
carries its request and beat number, so a resend that reads the wrong replay words is seen when a
member applies it. The channels offer requests at any time with a free mask and length, and can
hold ``valid`` low between payload beats, and the builder can leave the idle cycle after a trailer.
One response reaches the host per cycle. A power loss resets the member's endpoint at once, and
the host sees the low level for one cycle or more. Each run allows a set number of lost or
corrupted packets (faults). The switch ``GrpBoth`` makes every group request name both members.
The seven variants are listed below.

.. list-table:: Host group pipeline variants
   :header-rows: 1
   :widths: 30 70

   * - Variant
     - Contents
   * - ``snet_host_group_clean``
     - Two group requests of one or two words or a READ, beside one WRITE on member 0's channel,
       no faults
   * - ``snet_host_group_fault``
     - Two group requests of one word beside one WRITE, one fault, no payload or trailer gaps,
       no progress check
   * - ``snet_host_group_fault_both``
     - As ``snet_host_group_fault`` with both members in every group request, with the progress
       check
   * - ``snet_host_group_limit``
     - Two group requests of one word and no destination stream, two faults, group ``seq``
       starting at 15 and the group replay write pointer at 1
   * - ``snet_host_group_power``
     - One group request beside one WRITE, destination ``seq`` starting at 15, one power loss of
       either member
   * - ``snet_host_group_power_two``
     - Two group requests of one word and no destination stream, one power loss
   * - ``snet_host_group_power_fault``
     - One group request, one fault and one power loss

The sizes and run times on two threads, measured by ``make model``, are listed below. The
times are those that each checker reports, and the whole target took 19 min 33 s with the
generation and compilation of the checkers.

.. list-table:: Model sizes (make model)
   :header-rows: 1
   :widths: 24 46 15 15

   * - Model
     - Size
     - States
     - Time
   * - ``snet_replay.m``, window 2
     - 4 requests, seq modulo 16, attempt limit 3, 4 packets per link, queue 2
     - 744,321
     - 10 s
   * - ``snet_replay.m``, window 3
     - As above with a window of 3
     - 1,488,897
     - 23 s
   * - ``snet_host_pipe.m``
     - Window 4, seq modulo 8, attempt limit 2
     - 87,808
     - 47 s
   * - ``snet_group_two``
     - 2 members, group window 2, 2 group requests, seq modulo 16, attempt limit 2, 1 packet
       per link, queue 2
     - 11,023,234
     - 106 s
   * - ``snet_group_power``
     - As above with 1 group request and 1 power loss
     - 1,486,030
     - 23 s
   * - ``snet_group_dest``
     - 1 group request, destination window 1 with 2 WRITEs
     - 4,086,818
     - 96 s
   * - ``snet_group_dest_power``
     - 1 group request, 1 WRITE, 1 power loss
     - 9,117,026
     - 85 s
   * - ``snet_host_group_clean``
     - 2 members, group window 2, destination window 1, replay buffers of 2 words, 2 group
       requests of up to 2 words, 1 WRITE, seq modulo 16, attempt limit 2, 1 packet per link,
       queue 2, no faults
     - 383,932
     - 70 s
   * - ``snet_host_group_fault``
     - As above with requests of 1 word and 1 fault
     - 1,738,666
     - 126 s
   * - ``snet_host_group_fault_both``
     - As above with both members in every group request, and the progress check
     - 599,512
     - 111 s
   * - ``snet_host_group_limit``
     - 2 group requests of 1 word, no WRITE, 2 faults
     - 417,897
     - 54 s
   * - ``snet_host_group_power``
     - 1 group request, 1 WRITE, 1 power loss
     - 522,958
     - 68 s
   * - ``snet_host_group_power_two``
     - 2 group requests, no WRITE, 1 power loss
     - 316,116
     - 31 s
   * - ``snet_host_group_power_fault``
     - 1 group request, no WRITE, 1 fault and 1 power loss
     - 117,212
     - 11 s

Model Properties
----------------

``snet_replay.m`` checks the properties below.

* Every request is applied at most once, requests are applied in order, and a request is applied
  only when every older request was applied or failed.
* A request that completes without ``link_error`` was applied exactly once.
* Completions come in request order, once each.
* A READ completes only with its own RDATA, and with the register value of its first execution.
* A SYNC is alone in the window.
* Any state that is not finished has an enabled rule, and from every state a state with every
  request completed can be reached.

``snet_host_pipe.m`` checks the properties below in every cycle.

* No request is sent behind an outstanding READ or SYNC, before its SYNC, or into a window that
  is failing its entries.
* A SYNC is allocated only into an empty window and stays alone in it.
* A resend takes an entry inside the window, never a retired one.
* The resend pointer stays between the oldest and the next entry, and the window never holds
  more than 4 entries.
* A request taken without being sent never completes without ``link_error``.
* A window that needs a SYNC is failing all its entries, and nothing is resent from it.

``snet_host_group.m`` checks the properties below in every cycle.

* An entry is allocated only into a free slot, a SYNC or GSYNC only into an empty window, and no
  request is sent behind an outstanding READ, SYNC or GSYNC, before its SYNC or GSYNC, into a
  failing window, or with a member outside the synchronized mask.
* A resend takes an entry inside the window, never one from before a failure.
* Each window holds at most its depth, its resend pointer stays inside it, and the group window's
  live flags equal its outstanding slots. The free replay words and the words of the outstanding
  WRITEs add up to the buffer, and no word belongs to two entries.
* A SYNC or GSYNC is alone in its window, and a window that needs one is failing its entries.
* Each member applies a group write at most once, only when it is in the mask, in order and with
  the request's own payload words. A request that completes without ``link_error`` was applied by
  every member of its mask, and completions come in request order, once each. The WRITEs of
  member 0's own channel keep the write properties of ``snet_replay.m``.
* A request completes with ``link_error`` only after a fault or a power loss, or when it is a
  READ on the group channel.
* ``host_sched_idle[d]`` before its register is high only when no request naming ``d`` is offered,
  outstanding or being sent, and ``host_sched_group_idle`` only when no group request is.
* A state with every request completed can be reached from every state. The cycle rule is always
  enabled, so this is the deadlock check. Run alone with it, ``snet_host_group_fault`` took 302 s
  on two threads, so that variant runs without it. ``snet_host_group_fault_both`` runs it with the
  same fault and requests, but every group request names both members. Group requests to one
  member, and so a member left out and named again with its GSYNC, are checked for progress by
  the other variants, but not with one fault beside a WRITE.

Faults planted in copies of ``snet_host_group.m`` were each found: retirement on the
acknowledgement of one member, a replay pointer one word off, no check of the selection in the
header cycle, no reduction of the synchronized mask, and a rejected request taken into a window
that is not empty. Two faults that stall a window were planted in copies to show that the
progress check can fail. They are deliberate test faults, not kept in the model, and are
listed below.

.. list-table:: Planted faults for the progress check
   :header-rows: 1
   :widths: 40 60

   * - Planted fault
     - Result
   * - A timeout never rewinds the window, so a lost request is not resent
     - ``snet_host_group_fault_both`` reports that not every request can complete (65,337
       states). ``snet_host_group_fault`` passes it (175,735 states).
   * - A resend is neither sent nor counted as an attempt
     - ``snet_host_group_fault_both`` reports that not every request can complete (62,971
       states)

``snet_group.m`` checks the properties below.

* Every group write is applied at most once by each member, only by the members of its mask, and
  in order. A member applies it only when every older write whose mask holds the member was
  applied by it or failed.
* A group write that completes without ``link_error`` was applied by every member of its mask.
  Group completions come in request order, once each.
* The writes of the destination stream keep the properties of ``snet_replay.m``.
* A GSYNC is alone in the group window, and the mask of the youngest entry is within the
  synchronized mask.
* Any state that is not finished has an enabled rule. In ``snet_group_power`` and
  ``snet_group_dest``, a state with every request completed can also be reached from every state.
  The other two variants would run past five minutes with that check, so it is left out of them.

Model Limits
------------

The models leave the items below out.

* Power loss and the endpoint's reset. The message model starts with the endpoint at any
  expected ``seq``, which covers the state after a power return, but not a loss while requests
  are in flight.
* More than one destination window. ``snet_host_group.m`` shares the builder between the window
  of destination 0 and the group window, and the other destinations are covered by simulation.
* Corruption that changes ``dst``. It is modeled as a lost request, not as a NACK from another
  endpoint.
* Payload, response codes and status word contents.
* The window of 4 in the message model, and seq modulo 16 in the pipeline model. The message
  model runs windows of 2 and 3 with seq modulo 16, and the pipeline model runs the window of 4
  with seq modulo 8.
* Timeouts shorter than the round trip in the message model (M-4).
* Ring timing and insertion delay. The replay buffer's word accounting is modeled in
  ``snet_host_group.m`` only, with buffers of 2 words.
* In ``snet_group.m``: more than two members, group windows of 3 and 4, more than two group
  requests, more than one packet on a link, and more than one move of the shared space, which
  takes one of six sizes. READ on member 0's own channel.
* Status changes and polls of a member's own stream, which would add STATUS and NACK packets at
  any time. The model has a switch for them (``OwnTraffic``), and every variant runs with it at 0.
* Completion codes, the group member flag, GO, credits and the scheduler's group context.
* In ``snet_host_group.m``: more than two members, more than two request channels (the model
  has member 0's channel and the group channel), windows of 4, replay buffers of 32 words, group
  requests of more than two words, more than two group requests, more than one WRITE and READ on
  member 0's channel, and response codes. A run has at most two faults and one power loss.
  Timeouts fire only when nothing is in flight, and the quiet times end as in ``snet_group.m``.
* Other groups moving the shared space, in ``snet_host_group.m``. The exact count after GSYNC and
  the quiet time before GSYNC are therefore shown necessary by ``snet_group.m`` only. Each was
  removed in a copy of ``snet_host_group.m`` run with one fault and one power loss, and the copy
  still passed.
* The destination halves of G-1 and G-2. The destination variants pass with both fixes, but the
  counterexamples were found in the group space only.

Model Cases
-----------

Each finding is a case of the ring testbench, run in ``make test``, or of the top-level
testbench. The cases are listed below. The G-2 case at the top level is not a test of its own.
``top_group_error_power_loss`` cuts a group with a power loss and runs the next group on the
returned member. ``ring_host_group_g2_1`` holds the old GSYNC back in a behavioral node, and the
``ring_g2_*`` tests hold the old STATUS or GSYNC on a link of the ring of RTL nodes and endpoint
links, which the ring of ``jlb_top`` cannot do.

.. list-table:: Ring tests from the model
   :header-rows: 1
   :widths: 18 42 40

   * - Case and test
     - Stimulus
     - Expected
   * - M-1, ``ring_model_m1_1``
     - Channel 0: READ of an address, then WRITE of a new value to it. The RDATA is corrupted on
       the return link once.
     - No packet to domain 0 between the READ and its RDATA. The READ completes with the old
       value, the WRITE with ``RESP_OK``.
   * - M-2, ``ring_model_m2_1``
     - Channel 0: two READs back to back. The first RDATA is corrupted.
     - The second READ is not sent before the first RDATA. Both complete with their own data,
       in order.
   * - M-3, ``ring_model_m3_1``
     - Four WRITEs to one domain, every request corrupted twice, with RDATA of the other domains
       loading the return link so that NACKs wait for insertion
     - No endpoint queue overflow, every WRITE applied once and completed in order
   * - M-4, ``ring_model_m4_1``, ``ring_model_m4_2``
     - Every response from one endpoint (domain 1 or 3) lost for 5,000 cycles, attempt limit 2,
       with requests waiting on its channel, then the loss stops
     - Every request on that channel completes with ``link_error`` and none hangs. After the
       endpoint answers again, SYNC is sent first and requests complete normally.
   * - P-1, ``ring_model_p1_1``
     - Attempt limit 1, an injected CRC error on a WRITE to domain 2 while channel 2 has more
       requests waiting, three times under traffic
     - The outstanding requests fail with ``link_error``. The next packet to domain 2 on the
       ring is a SYNC, and the requests after it complete without error.
   * - P-2, ``ring_power_glitch_1``
     - ``dom_pwr_on`` of each domain in turn low for one cycle with requests outstanding to it
       (``+down=1``)
     - Every outstanding request to that domain fails with ``link_error`` within 100 cycles,
       and the next packet to it is a SYNC
   * - G-1, ``ring_group_g1_1``, ``ring_group_unsynced_1``
     - Group requests to {0,1} until the group ``seq`` wraps. The STATUS of member 0 after the
       GWRITE with group ``seq`` 0 is corrupted, so the timeout resends it, and ``dom_pwr_on[0]``
       is low for one cycle while the resent copy is between the host and node 0. The same
       with a WRITE of ``seq`` 0 to domain 0 on its own channel.
     - The reset endpoint drops the copy, so member 0 applies that GWRITE (and the WRITE) once.
       The outstanding entries fail with ``link_error``, and the next packet that names member
       0 is a GSYNC (a SYNC).
   * - G-2, ``ring_host_group_g2_1``
     - A behavioral node holds the GSYNC and the write of group {0} back, as if still on the
       ring, for up to 350 cycles of a 400-cycle response timeout, while ``dom_pwr_on[0]`` is
       low for 20 cycles. Twelve writes of group {1,2} then move the group space on, and two
       writes are sent to group {0} again.
     - The write under the power loss fails with ``link_error``. Every later write completes
       without ``link_error`` and is applied once, in order, by each member of its mask, the
       held GSYNC has been taken, and the host output ends at group ``seq`` 2.
   * - G-2, ``ring_g2_status_1``, ``ring_g2_status_2``, ``ring_g2_gsync_1``,
       ``ring_g2_gsync_2``
     - GSYNC 14 to member 0 after member 1 alone moved the space. Its STATUS reporting 15, or
       the GSYNC itself, is held on a link while ``dom_pwr_on[0]`` is low. Fifteen writes to
       member 0 fail without a send, so the next GSYNC is 14 again, and it is lost once in the
       STATUS case. The held packet is released 361 or 121 cycles after the fall, within the
       400-cycle timeout (`Old Group Packet on the Ring`_).
     - GSYNC 14 leaves no earlier than ``response_timeout`` cycles after the fall, the old
       acknowledgement reaches the host before it and is not counted, and the three later
       writes are applied once by member 0 and complete with ``RESP_OK``.
   * - G-2, top level, ``top_group_error_power_loss``
     - Group {0,1} with a one-cycle power loss of domain 0 just after START, then group {2,3},
       then group {0,1} again
     - Domain 0 ERROR and domain 1 ERROR in the first session, and every later verdict equal to
       the model's
   * - G-3, ``top_group_g3_two_members``, ``ring_host_group_single_1``,
       ``sched_group_leave_broken``
     - Group {0,1} with the isolation acknowledgement of domain 1 held low until its isolation
       timeout
     - Domain 1 ERROR. Domain 0 PASS with the verdict of its session run alone, its refills sent
       as GWRITE with a mask of one member, and no group ``link_error``.

Formal Proofs
=============

Proof Method
------------

Fourteen blocks are proved with SymbiYosys at small sizes: the flop FIFO, the ring node, the ring
of host, nodes and endpoint link layers, the endpoint register block with its buffers, the
isolation controller, the admission stage of the scheduler, the compactor and MISR of the
compare unit, the handshake clock crossing, the unlock engine, the March engine, its fail log,
the repair chain controller, the sequencer in LOS, and the sequencer with the compare unit for
the chain buffer pairing. Four more proofs show that
every request reaches the ring with a length that an endpoint serves. Each proof reads the RTL
unchanged together with a harness module in ``dv/formal/<unit>/``. The harness drives the
inputs, constrains them to the environment of `Proof Environment`_ or of the proof's own
section, keeps the history registers that the properties need and holds the properties as
immediate assertions. Each ``.sby`` file is one proof, and ``dv/formal/run.sh`` runs them all
for ``make formal``. The proofs run side by side, as many at a time as the machine has cores
(``FORMAL_JOBS`` sets another number), and the longest proofs start first. The runner prints one
line per proof as it ends, then every result in the order of the proof files and the totals, and
it exits non-zero unless every proof passed. A proof passes only when the engine reports PASS,
so a failed, unknown or unfinished proof is counted as failed. A proof still running after
900 s is stopped and counted as failed (``FORMAL_LIMIT`` sets another limit).

Every proof is unbounded except the five ring delivery proofs, the crossing's progress proof,
the March engine's address order proof, the LOS sequence proof and the chain pairing proof,
which are bounded model checks to the depth given in `Ring Delivery`_, `Group Delivery`_,
`Handshake Crossing`_, `March Engine and Repair Chain Proofs`_, `LOS Sequence`_ and `Chain
Pairing Proof`_. The FIFO,
node, endpoint buffer, isolation, crossing, request length, repair update and fail count proofs use
``abc pdr``, which either finds an inductive invariant or a counterexample, so no
depth applies. The admission, compaction, MISR and unlock proofs use
k-induction with the depth given in their sections. Each property of the other proofs also exists as
a concurrent assertion in a bound checker (``rtl/chk/``), which runs in the simulator in the tests
named in the table of `Proof Results`_. The ring delivery and endpoint buffer proofs are the
exceptions, and their sections say what the checkers hold instead.

Proof Results
-------------

The 30 proofs are listed below. In the final run of release 1.4.1, ``make formal`` passed all
30 proofs in 193 s, four at a time beside the other targets of ``bash .ci/run``. The longest was
``chain_pairing`` at 153 s.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 12 18 32 10 28

   * - Unit
     - Proof
     - Property
     - Result
     - Concurrent assertion, simulation tests
   * - ``jlb_fifo``
     - ``fifo_d2w4``, ``fifo_d3w3``, ``fifo_d4w2`` (depth 2, 3 and 4, width 4, 3 and 2)
     - The count equals pushes minus pops and never exceeds the depth. No push is accepted
       when full, and every push is accepted when not full. ``pop_valid`` equals a non-zero
       count. Two arbitrary tagged words leave with their data, in push order and exactly
       once.
     - Pass
     - ``a_count_matches_shadow``, ``a_count_range``, ``a_no_push_when_full``,
       ``a_push_ready_when_not_full``, ``a_no_pop_when_empty``, ``a_order_kept``, in
       ``common_fifo`` and ``common_fifo_s2``
   * - ``jlb_snet_node``
     - ``snet_node``
     - Passing words leave in order and exactly once, with their sop and eop, and at most
       seven are held in the node. Words of a packet for the node reach the endpoint one cycle
       later, unchanged, and are never forwarded. A group packet (node 2 as a member below,
       at or above the highest member, or outside the mask) reaches the endpoint of a powered
       member one cycle later, is removed by the highest powered member and passed by every
       other node. While ``dom_pwr_on`` is low at a header the packet is forwarded, and no
       insertion starts. Inserted words leave in order and exactly once. The output never nests
       a packet in another or splits one, and the zero end word appears only after the
       endpoint dropped a packet.
     - Pass
     - ``a_pass_order``, ``a_pass_in_flight``, ``a_rx_exact``, ``a_tx_word``,
       ``a_closing_word``, ``a_out_framing``, ``a_out_not_split``,
       ``a_bypass_inserts_nothing``, ``a_pass_rule``, ``a_group_last_member_removes``,
       ``a_group_lower_member_passes``, ``a_group_other_passes``,
       ``a_group_member_delivers``, ``a_group_other_no_delivery``, in the ring, group ring and
       top-level tests
   * - Ring of ``jlb_snet_host``, two ``jlb_snet_node`` and two ``jlb_ep_link``
     - ``snet_ring_far``, ``snet_ring_near`` (depth 37), ``snet_ring_clean`` (depth 60)
     - A write is applied only at its destination, at most once and in order, and exactly
       once while no request has failed. Every completion belongs to an outstanding request,
       comes in order, and without ``link_error`` follows the request's application. On the
       clean ring every request completes within 15 cycles (`Ring Delivery`_).
     - Pass, bounded
     - ``a_apply_own_node``, ``a_apply_once_in_order``, ``a_apply_when_due``,
       ``a_expected_seq`` of ``jlb_snet_ring_chk`` and ``a_cpl_in_order``,
       ``a_cpl_error_clean`` of ``jlb_snet_host_chk``, in the ring and top-level tests
   * - Ring of a stand-in group sender, two ``jlb_snet_node`` and two ``jlb_ep_link``
     - ``snet_ring_group`` (depth 34), ``snet_ring_group_clean`` (depth 46)
     - Every group write is applied by both members exactly once, in order, as a group write,
       and only once sent. On the clean ring the highest member removes every group packet
       and both members have applied all three writes by cycle 42 (`Group Delivery`_).
     - Pass, bounded
     - ``a_apply_once_in_order``, ``a_apply_when_due``, ``a_group_expected_seq`` of
       ``jlb_snet_ring_chk``, ``a_group_write_applied`` and ``a_group_flag_stream`` of
       ``jlb_ep_link_chk``, ``a_group_last_member_removes`` of ``jlb_snet_node_chk``, in the
       group ring tests. The harness holds each property also as a concurrent assertion,
       run in ``ring_group_proof_sim_1`` and ``_2``.
   * - ``jlb_ep_regs``
     - ``ep_buf_push_full``
     - Neither the seed nor the golden buffer is ever pushed while full (`Endpoint Buffers`_).
     - Pass
     - None. ``a_push_full_not_applied`` and ``a_push_full_with_pop`` of ``jlb_ep_buf_chk``
       check that such a push changes nothing, in the top-level tests
   * - ``jlb_iso``
     - ``iso_safety_powered``
     - ``dom_rst_req`` is high only while ``dom_iso_req`` is high, and rises only after the
       isolation acknowledge is seen and while the reset acknowledge is seen low.
       ``dom_iso_req`` rises only while its acknowledge is seen low, and falls only after a
       completed reset handshake. ``iso_seq_force_clk`` is high during the reset and
       ``iso_ep_in_function`` only while ``dom_iso_req`` is low.
     - Pass
     - ``a_reset_only_isolated``, ``a_reset_after_iso_ack``, ``a_reset_four_phase``,
       ``a_isolate_four_phase``, ``a_release_after_reset``, ``a_clock_forced_in_reset``,
       ``a_function_released``, in ``iso_prompt`` and the other ``iso_*`` tests
   * - ``jlb_iso``
     - ``iso_safety``
     - As ``iso_safety_powered``, with a domain that drops its acknowledges when powered down
     - Pass (`Proof Counterexample`_)
     - As above
   * - ``jlb_iso``
     - ``iso_progress``
     - With a domain that answers every request within 6 cycles, an isolation request is
       acknowledged on ``iso_ep_isolated`` within 19 cycles, a restore request ends with
       ``iso_ep_in_function`` within 38 cycles, and no timeout is reported.
     - Pass
     - ``a_isolate_bound``, ``a_restore_bound``, ``a_no_timeout``, in ``iso_prompt`` and the
       other ``iso_*`` tests
   * - ``jlb_sched_admit``
     - ``sched_admit``
     - Descriptors are admitted or skipped in program order, every admission, repairs
       included, fits under the ``BUDGET`` of its decision cycle, a repair goes only to an
       idle, powered domain that wants one, a MEMORY descriptor is skipped with ERROR only for
       an unrepaired domain, a descriptor that breaks the launch rule is never admitted and
       gives one skip pulse, and a waiting one that fits is admitted within five cycles
       (`Power-Budget Admission`_).
     - Pass
     - ``a_admit_budget_in_force``, ``a_admit_in_program_order``, ``a_skip_in_program_order``,
       ``a_admit_in_time``, the repair and MEMORY admission checks and the launch rule checks
       of ``jlb_sched_chk``, in the top-level tests and ``sched_*``
   * - ``jlb_cmp_compactor``
     - ``cmp_compactor``
     - An error on one or two unmasked chains changes the compactor output, with an all-zero
       good response (`Compaction and MISR`_).
     - Pass
     - ``a_chain_error_seen``, in the top-level tests
   * - ``jlb_cmp_misr``
     - ``cmp_misr``
     - The signature and window snapshots are linear in the compacted stream
       (`Compaction and MISR`_).
     - Pass
     - ``a_misr_linear``, in the top-level tests
   * - ``jlb_cdc_hs``
     - ``cdc_hs``
     - The source holds its word while the destination may capture it, and each request is
       captured once with its own data and taken at most once, across resets of either side
       (`Handshake Crossing`_).
     - Pass
     - ``a_src_quiet_under_capture``, ``a_take_once``, in ``common_cdc_*``, the unlock tests
       and the top-level tests
   * - ``jlb_cdc_hs``
     - ``cdc_hs_loss``
     - A word is lost to a destination reset only with ``src_drop_p`` (`Handshake Crossing`_).
     - Pass
     - ``a_src_drop_at_peer_reset``, in the same tests
   * - ``jlb_cdc_hs``
     - ``cdc_hs_progress``
     - The source opens within 32 of its edges after the start-up reset, with neither clock
       rising twice between two edges of the other. Bounded, depth 68 (`Handshake Crossing`_).
     - Pass
     - ``a_no_wedge``, in the same tests
   * - ``jlb_auth_engine``
     - ``auth_unlock_tap``
     - Access is unlocked only by a matching response, failures are counted and lock out at
       three until ``por_n``, and ring requests need an unlock and no running program
       (`Unlock Engine`_).
     - Pass
     - ``a_no_unlock_in_lockout``, ``a_no_run_in_lockout``, ``a_idle_in_lockout``, in the
       ``auth_*`` tests and the top-level tests
   * - ``jlb_auth_engine``
     - ``auth_unlock``
     - As ``auth_unlock_tap``, without the assumption taken from the TAP
     - Pass
     - As above
   * - ``jlb_sched_ctx`` with its fetch block and completion FIFO
     - ``req_len_ctx``
     - Every request is a WRITE of 1 to 16 words or a READ of 1 to 4 words, and the last flag
       falls on the beat that the length predicts (`Request Lengths`_).
     - Pass
     - ``a_req_served``, ``a_req_last`` of ``jlb_sched_chk``, in the top-level tests
   * - ``jlb_auth_engine`` with the cipher
     - ``req_len_auth``
     - As ``req_len_ctx``, for the external channel
     - Pass
     - ``a_ring_req_served``, ``a_ring_req_last`` of ``jlb_auth_chk``, in the ``auth_*`` tests
       and the top-level tests
   * - ``jlb_snet_host_tx``
     - ``req_len_tx``
     - A new header carries the op and length of the channel beat taken with it, and a resend
       header those of its window entry. The window entry gets those of the beat, and a resend
       is taken only while the window offers it.
     - Pass
     - ``a_new_header``, ``a_take_ready``, ``a_resend_header``, ``a_header_source``,
       ``a_alloc_len`` of ``jlb_snet_host_chk``, in the ring and top-level tests
   * - ``jlb_snet_host_window``
     - ``req_len_win``
     - A resend offers the op and length allocated with its ``seq``.
     - Pass
     - ``a_resend_len`` of ``jlb_snet_host_chk``, in the ring and top-level tests
   * - ``jlb_mbist``
     - ``mbist_address_order``
     - Every operation falls on the address of its visit, in element order and in the
       element's address order, each word once per element (`March Engine and Repair
       Chain Proofs`_). Bounded, depth 40.
     - Pass
     - ``a_element_first_address``, ``a_address_step``, ``a_element_last_address`` of
       ``jlb_mbist_chk``, in the ``mbist_*``, memory cluster and memory top-level tests
   * - ``jlb_bisr``
     - ``bisr_update``
     - The update strobe is pulsed once, only after a full second pass that matched the image
       and without an abort.
     - Pass
     - ``a_update_after_full_match``, ``a_update_single``, ``a_no_update_after_abort``,
       ``a_shift_count`` of ``jlb_bisr_chk``, in the ``bisr_*``, cluster and top-level tests
   * - ``jlb_mbist_log``
     - ``mbist_count_saturate``
     - The failing read count counts logged failing reads, saturates at its maximum and is zero
       after a clear, at 8 bits (`March Engine and Repair Chain Proofs`_).
     - Pass
     - ``a_reads_saturate``, ``a_reads_count``, ``a_reads_hold`` of ``jlb_mbist_chk``, in
       ``mbist_count_saturate`` and ``mbist_stuck_overflow``
   * - ``jlb_seq``
     - ``seq_los``
     - In LOS the capture pulse follows every launch in the next cycle and never comes without
       one, scan enable is low only in the capture cycle and after the last unload, a wait
       comes only right after the trailing settle, the pattern time without a wait is
       ``(L-1)*D + 2 + S``, and an abort gives the outside-test values in the next cycle
       (`LOS Sequence`_). Bounded, depth 30.
     - Pass, bounded (run alone)
     - ``a_los_capture_after_launch``, ``a_los_capture_follows_launch``,
       ``a_los_scan_en_low_at_capture``, ``a_los_wait_after_settle``, ``a_pattern_time``,
       ``a_abort_next_cycle`` of ``jlb_seq_chk``, in the top-level tests (and the cluster
       tests of ``make coverage``)
   * - ``jlb_seq`` and ``jlb_cmp``
     - ``chain_pairing``
     - The chain buffer stays paired with the fail FIFO and holds the parity of each window, no
       compare of a chain capture session is made on a full chain buffer, no snapshot is
       overwritten while an older window waits, START empties the chain buffer and no unload slot
       follows an abort (`Chain Pairing Proof`_). Bounded, depth 32.
     - Pass, bounded
     - The chain assertions of ``jlb_cmp_chk``, ``jlb_dp_chk`` and ``a_held_snapshot`` of
       ``jlb_seq_chk`` (`Chain Pairing Proof`_), in the top-level tests (and the cluster tests
       of ``make coverage``)

The node checker is also in the ring file list, so its assertions run in every ring test.

Proof Environment
-----------------

The harnesses of the FIFO, node and isolation proofs constrain the inputs as follows. Everything
else is free in every cycle. The other harnesses are described in their own sections.

* Every harness asserts its unit's reset in the first cycle and, unless stated below, never
  again.
* FIFO. Push, pop and data are free. Two tags mark the words that are tracked, the second
  after the first.
* Node (node identifier 2). The ring input obeys sop and eop framing, and may have gaps inside
  a packet. The endpoint presents a packet of 1 to 6 words (the longest response, RDATA of four
  words) one word per pop, and may drop it in mid-packet at any time as an endpoint reset
  does. ``dom_pwr_on`` is free. The node routes on the header's dst field only, so the harness
  uses the low eight data bits of each word for its source, a copy of its sop and eop, a running
  number and the expected delivery. The dst field is free. The number is three bits wide,
  which is enough because at most seven passing words are in flight.
* Isolation controller. ``rst_n``, ``dom_pwr_on``, ``ep_iso_timeout`` and both requests from
  the endpoint are free. Each acknowledge changes only to the value of its request, after any
  delay. In ``iso_safety`` an acknowledge may also fall while ``dom_pwr_on`` is low, as a
  powered-down domain does. In ``iso_progress`` each acknowledge follows its request within 6
  cycles, and ``rst_n`` and ``dom_pwr_on`` may toggle only until both are first seen high.
  The bounds are counted from that cycle, and they are tight: 18 and 37 cycles fail.

Power-Budget Admission
----------------------

``sched_admit`` proves ``jlb_sched_admit`` alone, unbounded by k-induction at depth 8. The harness
plays the program sequencer, the fetch unit and the four session contexts. The sequencer starts
a program only while the admission side is idle, leaves RUN at the last descriptor, at a read
error or at any time by abort, and returns to idle only when the admission side is idle. The
fetch unit reads one descriptor at a time, granted only while requested, in eight beats with any
gaps and a read error on any beat. A context holds its weight from the cycle after its start
pulse until the session ends at any time, and returns to idle at any later time. ``BUDGET``,
``dom_pwr_on``, the endpoint and host idle flags and the report handshake are free in every
cycle, and so are the repair inputs: the repair wants and pending flags, the repair-loaded flags,
the automatic repair enables, the repair weight and the program's repair block. A descriptor is a
LOGIC or a MEMORY descriptor with any member mask, launch bit and settle, and a group session runs
from its start pulse until a free input ends it. The harness sets ``ScanEnOneCycle`` to 4'b0110,
so domains 0 and 3 lack a one-cycle scan enable. Every descriptor carries its number in the
program in the low bits of its mask table address, and the harness keeps its own copy of the
descriptors of the running program. The properties are listed below.

.. list-table:: Admission properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_admit_head``
     - An admitted descriptor is the oldest descriptor of the running program that has not been
       admitted or skipped, it has no read error, and only its domain gets the start pulse.
   * - ``a_skip_head``
     - A skipped descriptor is that oldest descriptor, and the report names its domain.
   * - ``a_admit_fits``
     - In the decision cycle the domain's context, endpoint and host were idle, the domain was
       powered, the descriptor was valid, and the held weight plus its weight was at most the
       ``BUDGET`` of that cycle.
   * - ``a_admit_within_budget``
     - Every admission, a repair included, keeps the weight held in the cycle before plus its
       own weight within the ``BUDGET`` of its decision cycle.
   * - ``a_repair_wanted``
     - A repair is admitted only for an idle, powered domain that wants one.
   * - ``a_skip_error``, ``a_skip_not_run``, ``a_skip_verdict``
     - ERROR only for an invalid descriptor, a weight (times the members) above ``BUDGET``, a
       mask of one member or a MEMORY descriptor of powered domains of which one has automatic
       repair on and its repair not loaded, NOT_RUN only for an unpowered domain or member, and
       no other verdict.
   * - ``a_admit_in_time``
     - A descriptor at the head that is valid and powered, whose context, endpoint and host are
       idle and that fits under an unchanged ``BUDGET`` is admitted (start pulse) no later than
       the fifth consecutive cycle in which this holds.
   * - ``a_queue_bound``
     - At most two fetched descriptors wait.
   * - ``a_one_group``
     - A group is admitted only while no group session runs, and every member gets the start
       pulse. Its weight in ``a_admit_within_budget`` is the descriptor weight times the members,
       and ``a_skip_head`` names the lowest member.
   * - ``a_admit_launch_rule``
     - No descriptor that breaks the launch rule is admitted. It breaks the rule when it is a
       LOGIC descriptor in LOS or with a settle of 0 that names a domain without a one-cycle
       scan enable, or a MEMORY descriptor with the launch bit. Such a descriptor counts as
       refused in ``a_skip_error``.
   * - ``a_launch_skip_pulse``
     - The launch skip pulse is high exactly in the cycle of the first report of a skipped
       descriptor that breaks the launch rule, so a group is counted once.

Because ``BUDGET`` is read in every decision cycle, a budget lowered below the running total
stops no session and admits nothing until the held weight plus the head's weight fits the new
value. ``a_admit_fits`` proves this rule, and ``a_admit_in_time`` counts from the write. The
standing form, that the weights held at any time never exceed the budget in force when the
youngest of them was admitted, follows because a session's weight only leaves the held sum. It
was also written as a proof of its own over the subset sums of every admission order, and
neither ``abc pdr`` (10 minutes) nor k-induction (5 minutes) decided it, so it is not part of
``make formal``.

In simulation the standing form is checked by ``a_held_within_budget`` of the scheduler
checker. The check is suspended from a lowering of ``BUDGET`` until the held weight is zero in a
cycle without a start pulse, because a session decided under the old budget shows as held only
in the cycle after its start pulse. ``sched_budget_drop_idle`` lowers ``BUDGET`` from 100 to 10
at the edge that ends the decision cycle of a session of weight 20, while no weight is held. It
fails unless the start pulse cycle shows the lower budget with nothing held, and expects that
session to pass and the next descriptor, also of weight 20, to be skipped with ERROR. With the
suspension ended by a zero held weight alone, the test fails on ``a_held_within_budget`` in 97
consecutive cycles while the session holds its weight.

The proof leaves out the real contexts, whose held flag is checked against the harness's model
by ``a_held_after_start``, ``a_start_when_idle`` and ``a_held_not_idle`` in the scheduler
checker. It also leaves out the descriptor fields other than the domain, weight, last flag,
pattern count, reseed interval and window length, the tag counter, and the fetch unit's
arbitration. A bounded run with a collision of two admissions reached it at step 21, so the
proof is not vacuous. That run is not committed.

Compaction and MISR
-------------------

``cmp_compactor`` proves on ``jlb_cmp_compactor`` that an error pattern on one chain, or on two
different chains, with those chains unmasked and any mask on the others, gives a nonzero
compactor output. The chains are free 9-bit indices, and the good response is zero. With a free
good response the same property, and the linearity of the compactor in its sample, were not
decided by any of the solvers tried (10, 6 and 3 minutes), because they have no parity
reasoning. Linearity in the sample follows from the structure of the compactor, whose sample is
masked and then enters XOR trees only, and the checker tests the property with the real sample
in every shift cycle (``a_chain_error_seen``).

``cmp_misr`` proves on ``jlb_cmp_misr`` that three copies under the same control (clear, update,
window end and window reset, all free), fed a good stream, the good stream XOR an error stream,
and the error stream alone, always hold signatures and window snapshots whose XOR is zero, and
the same window index and pattern number. Both proofs are unbounded, by k-induction at depth 2.


Ring Delivery
-------------

The ring delivery proofs join the shipped ``jlb_snet_host`` (window of 4, 32-word replay
buffers), nodes 0 and 1 and two endpoint link layers in one ring, host to node 0 to node 1 and
back (``dv/formal/snet_ring``). Domains 2 and 3 are powered down and channels 2 to 4 are idle.
The register side of each endpoint is replaced by constants (write code ``RESP_OK``, status
word 0, no STATUS request of its own, read data 0). The reset is asserted in the first cycle
only. The attempt limit is free and constant, and the response timeout is 24 cycles, longer than
the fault-free round trip of 14 cycles. A channel sends one-word WRITEs back to back, at most
seven, each carrying its destination in bits 31:28 and its request number in bits 2:0.

Each of the three links of the ring can flip one free data bit of any word, at most once per
packet and link, until a free stop input is raised. Valid, sop and eop are never corrupted. A
packet crosses at most three links, and CRC-16 with polynomial 0x1021 detects every error of up
to three bits at these lengths, so every corruption is detectable. The three proofs differ in
stimulus and depth, as listed below.

.. list-table:: Ring delivery proofs
   :header-rows: 1
   :widths: 22 58 20

   * - Proof
     - Stimulus
     - Depth
   * - ``snet_ring_far``
     - Channel 1 to node 1, the far node, with corruption
     - 37
   * - ``snet_ring_near``
     - Channel 0 to node 0, with corruption
     - 37
   * - ``snet_ring_clean``
     - Channels 0 and 1 together, no corruption
     - 60

The properties are listed below.

.. list-table:: Ring delivery properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_apply_own_node``
     - An applied write carries the endpoint's own node number.
   * - ``a_apply_once_in_order``
     - Applied request numbers rise strictly and were sent.
   * - ``a_apply_no_skip``
     - While no ``link_error`` has been seen, the applied number is the next one.
   * - ``a_apply_single_word``
     - A one-word request applies one word.
   * - ``a_cpl_has_request``, ``a_cpl_op``
     - A completion has an outstanding request and carries its op.
   * - ``a_cpl_applied``
     - A completion without ``link_error`` is for a request that was applied.
   * - ``a_cpl_idle_channels``
     - An idle channel gets no completion.
   * - ``a_cpl_bound``
     - ``snet_ring_clean`` only: every request completes within 15 cycles of its payload beat.

A depth of 37 covers the SYNC round trip, the first four requests sent, three applied and the
first completion, with corruption of any word in that time, including a header corrupted so
that the request goes to the other endpoint or back to the host, and the resends that NACKs
start. It does not reach a resend by timeout, which comes about 24 cycles after a loss.
"Exactly once" is therefore proved as at most once, in order, without a gap while nothing
failed, and applied before a good completion. A request that is neither applied nor completed
within the depth is not a failure.

Each property was shown to fail in a copy of the design with a planted fault (a window that
completes SYNC entries or retires an entry without an acknowledge, a link that applies every
WRITE or takes a duplicate as in sequence or does not advance its read pointer, a host that
routes completions to the external channel). ``a_cpl_bound`` was shown failing only with a bound
of 14, below the real latency of 15 cycles with two channels. None of these runs is committed.

The proofs leave out READ, multi-word WRITEs, free request timing, both channels under
corruption, STATUS requests of the endpoint, power loss, endpoint reset, the safety-test
injection and the external channel. They run the shipped window and replay buffer sizes,
because these are package constants of the host, the window and the endpoint. Completion within
a bound after corruption stops is written but checked only on the clean ring. After corruption
the worst case is about 60 cycles past the stop, and a bounded run with corruption took about
150 s at depth 38. A longer run of ``snet_ring_far`` outside ``make formal`` reached depth 47
in 510 s without a failure and was then stopped. ``abc pdr`` ran for 15 minutes on the clean
ring without a result.

In simulation the delivery rules are checked by ``jlb_snet_ring_chk``, bound into every
endpoint link layer, and by the ring delivery section of ``jlb_snet_host_chk``. The endpoint
checker keeps its own CRC check, packet queue and expected sequence number per the endpoint
receive rules. The link between a channel's request and the endpoint's write, and the
completion bound, are checked only by the proofs.

Group Delivery
--------------

The group delivery proofs join nodes 0 and 1 and two endpoint link layers in a ring with a
stand-in for the host's group channel (``dv/formal/snet_ring``), because the host's group
channel is not part of the proof. The stand-in is written from the host group rules of the
interface specification. It sends GSYNC(0) to mask ``0011`` and then three one-word GWRITEs with
seq 1 to 3, each carrying its write number in bits 2:0, with a group window of two and GSYNC as
a barrier. It counts a member's acknowledgement once the member has reported 1, retires the
oldest entry when both counted acknowledgements have passed it, resends from a counted member's
acknowledgement on NACK (from the oldest entry otherwise) and from the oldest entry after 24
cycles without a retirement. The register side of each endpoint is replaced by constants as in
`Ring Delivery`_, the links corrupt as there, and the reset is asserted in the first cycle only.

``snet_ring_group`` runs with corruption to depth 34. That covers the GSYNC round trip through
both members, the first two GWRITEs applied by both, and corruption of any word in that time
with the NACK resends it starts, but not a resend by timeout. ``snet_ring_group_clean`` runs
without corruption to depth 46 and adds the removal by node 1 and completion of all three writes
by both members by cycle 42. The fault-free run applies the last write at cycle 41, and the
proof was shown failing with a bound of 40. The harness properties are listed below.

.. list-table:: Group delivery properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_group_write_flag``
     - Every write applied by a member carries ``link_ep_wr_group``.
   * - ``a_group_once_in_order``
     - The applied write number is the member's next one, so each write is applied once, in
       order and without a gap.
   * - ``a_group_only_sent``
     - The applied write number was admitted by the sender.
   * - ``a_group_single_word``
     - A one-word GWRITE applies one word at its address.
   * - ``a_group_removed_by_last``
     - ``snet_ring_group_clean`` only: no group word on the link from node 1 to the host.
   * - ``a_group_complete``
     - ``snet_ring_group_clean`` only: both members have applied all three writes by cycle 42.

``a_group_once_in_order`` failed, as it should, in a copy of the link that took a duplicate
GWRITE as in sequence, run in the simulator build of the harness. The proofs leave out
per-destination traffic beside the group stream, multi-word GWRITEs, power loss, endpoint reset
and a group of more than two members. The group ring tests cover those in simulation.

Endpoint Buffers
----------------

``ep_buf_push_full`` proves on ``jlb_ep_regs`` with free inputs that neither ``jlb_ep_buf``
instance (seed and golden buffer) is pushed while full. A checker bound to both buffers holds the
property ``!(buf_push && buf_full)``. The proof is unbounded (``abc pdr``). The register block
refuses a write to a full buffer itself with ``RESP_OVERFLOW``, so the push never reaches the
buffer. A weaker assertion (no push at all) was seen to fail, so the bound checker is part of
the proof. The property has no concurrent form in ``jlb_ep_buf_chk``, whose assertions check
only that a push to a full buffer changes nothing.


Handshake Crossing
------------------

``cdc_hs`` and ``cdc_hs_loss`` prove ``jlb_cdc_hs`` with both clocks and both resets free
(multiclock, ``abc pdr``), so a reset of either side can fall at any phase of either clock while a
word crosses. No control logic reads the data, and each data bit is one flop per side, so the width
does not change the rule. ``cdc_hs`` runs at ``Width`` 2. Each request carries its own number,
counted over every reset, and the destination notes the number of each word it captures. A source
reset clears the note, and so does the first destination edge that sees a newer request, so that
numbers wrapping over requests lost to resets never match it. A request may be lost to a reset of
either side or end with ``src_drop_p``. The capture properties apply to a request fired after the
last source reset, because a reset that coincides with the source edge of a fire loses the word
although the offer saw ``src_ready``. The destination also notes the number of each word it hands
over, and that note survives resets of either side. This harness holds two crossings, one in each
direction between the two clock domains. They share only the clocks and resets, which are free or
bounded alike both ways, so the proofs run with the first one alone (``BothWays`` selects both).
The properties are listed below.

.. list-table:: Crossing properties
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Statement
   * - ``a_source_quiet_under_capture``
     - The source takes no word while the destination's capture condition is true, so the held
       word never changes while it may be sampled.
   * - ``a_capture_once``
     - A capture happens only while the latest request is not yet captured.
   * - ``a_capture_data``, ``a_data_stable``
     - The held word is the latest request's word from the request until its capture.
   * - ``a_no_overwrite``
     - No new request is taken before the last one was captured, unless a reset of either side
       or a drop came in between.
   * - ``a_take_once``
     - No word is handed over at the destination twice, whatever reset came in between.
   * - ``a_no_silent_loss`` (``cdc_hs_loss``)
     - A new request follows a word that was handed over, a ``src_drop_p`` or a source reset,
       so a destination reset never loses a word without a drop report.
   * - ``a_no_wedge`` (``cdc_hs_progress``)
     - With the destination always ready and both sides out of reset, the source is ready
       again within 32 of its edges after the last reset or word.

``cdc_hs_loss`` has a smaller harness of its own, with one crossing at ``Width`` 1 and no request
numbers. A free input picks one fire as the watched request, and only that request carries a data
bit of 1, so a word handed over with that bit is the watched word. Any fire can be the watched one,
so the property covers every request. The two data registers, which have no reset, start at 0,
which removes no behavior because no control logic reads them. Four flags note the watched fire,
the handover of its word, and a ``src_drop_p`` or source reset after it. Three helper assertions
are proved together with the property. While the watched word is neither handed over nor excused,
the source's data register holds it, the destination's holds it whenever ``dst_valid`` is set, and
the source is either busy in its run state or closed with its drop report pending. A fourth
excludes the unused state codes and settle counts. The helpers cut the search by about a third. The
proof runs ``abc pdr`` without its anytime schedule (``-l``), whose time limits made the search and
its length depend on the machine's load. The search is then the same on every run (about 144,000
SAT calls), and the proof took 12 s alone on one core here. A second fire after the watched word
was handed over, and one after a drop alone, were both reached in runs with the property inverted
(steps 72 and 103), so the property is not vacuous.

The loss proof was run on copies of ``jlb_cdc_hs.sv`` with one line changed each, as listed
below, with the wall-clock time of each run. These runs are not committed. On the first two faults
a helper assertion fails first, and with the helpers taken out the property itself failed after
670 s and 874 s.

.. list-table:: Loss proof on planted faults
   :header-rows: 1
   :widths: 46 18 36

   * - Fault
     - Time
     - Result
   * - ``src_drop_q`` always loaded with 0
     - 5 s
     - Fails ``h_source_waits`` at step 47
   * - ``src_busy`` compares with ``src_ack_sync``, without the two extra stages
     - 9 s
     - Fails ``h_source_waits`` at step 80
   * - ``dst_src_ack_q`` toggles on ``dst_capture`` instead of ``dst_fire``
     - 15 s
     - Fails ``a_no_silent_loss`` and ``h_source_waits`` at step 74
   * - ``src_peer_up`` removed from the opening condition of ``SRC_CLOSE``
     - 13 s
     - Passes, no word is lost silently
   * - ``!src_ack_delay_q[1]`` removed from the step from ``SRC_OPEN`` to ``SRC_RUN``
     - 13 s
     - Passes, no word is lost silently

The progress proof needs a bound on the clock ratio, and ``cdc_hs_progress`` allows no clock to
rise twice between two edges of the other. ``abc pdr`` did not finish it, so it is a bounded check
to depth 68. The count of 32 source edges can only complete after step 64, so the check covers the
opening after the start-up reset and resets in its first few steps. A wedge after later resets is
checked in simulation by ``a_no_wedge`` of ``jlb_cdc_hs_chk`` and by the recovery bound of
``common_cdc_*``.

With a destination that opens at once after its own reset, with no settle marks and its
synchronized view of the far reset starting released, ``cdc_hs`` fails ``a_capture_once`` at
step 72. That run is not committed.

The proof leaves out metastability, which the extra synchronizer flops and the four settle
beats after a source reset address. With a source that has no settle beats, the proof fails
``a_source_quiet_under_capture`` within seconds, so it is not vacuous. That run is not
committed.

Unlock Engine
-------------

``auth_unlock`` and ``auth_unlock_tap`` prove ``jlb_auth_engine`` with ``jlb_present80`` in
place, unbounded by k-induction at depth 4. Commands, replies, TRNG words, the key, the external
channel, ``sched_auth_busy``, the TAP reset and the engine reset are free. ``por_n`` is low in
the first cycle only, and the key is constant after it. The harness tracks the challenge and
each attempt itself and compares the cipher state in its compare cycle with the submitted
response. The properties are listed below.

.. list-table:: Unlock properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_unlock_after_match``
     - Access is unlocked only in the cycle after a result that matched the response of a
       waiting challenge, with no relock or TAP reset since the response.
   * - ``a_match_unlocks``
     - Such a result unlocks access unless a relock or reset comes in that cycle.
   * - ``a_cipher_input``
     - The cipher starts on the waiting challenge and the device key.
   * - ``a_no_run_without_attempt``
     - The cipher runs only for a response taken before the third failure counted.
   * - ``a_fail_count``, ``a_lockout``
     - The failure count is the number of failed attempts, saturated at three, one step per
       failure, and lockout is set exactly at three. A failed attempt counts only if the engine
       is still out of reset in the cycle after its result.
   * - ``a_lockout_holds``, ``a_no_unlock_in_lockout``
     - Lockout holds through every ``rst_n`` and TAP reset until ``por_n``, and access is never
       unlocked while locked out.
   * - ``a_ring_only_unlocked``
     - A ring request is issued only for a command taken while access was unlocked, no program
       ran (``sched_auth_busy`` low) and no relock came.

``auth_unlock_tap`` adds one assumption taken from the TAP: no response reaches the engine in
the cycle after a cipher result, because shifting in a response takes at least 64 ``tck``
cycles. ``auth_unlock`` proves the same properties without it. The third failure counts one
cycle after its result, and a response taken in that cycle comes after the third failure, so
the harness starts no attempt for it and the engine must drop it. Both proofs use helper
invariants that tie the harness's attempt, challenge, pass and failure registers to the
engine's, and ``h_lockout_idle``: while locked out no attempt runs and no pass is pending. An
unlock while a program runs is allowed by the interface specification (Requests that Meet), so
the proof shows instead that no ring request is issued while ``sched_auth_busy`` is high. The
proof leaves out the TAP, the two crossings and the cipher's own correctness, which the
PRESENT-80 test vectors check in simulation. A bounded run with a constant key reached an unlock
at step 40 in the ``auth_unlock_tap`` harness, and ``auth_unlock`` fails on an engine that
takes a response in the cycle in which the third failure is counted, so the proof is not
vacuous. Neither run is committed.

Request Lengths
---------------

The endpoint link layer answers ``RESP_BAD_LEN`` in two cases only: a well-formed in-sequence
WRITE with a length of zero, and a READ with a length of zero or above ``MaxReadLen`` (4). A
WRITE whose payload count differs from its length is not well formed and gets no code. The code
is therefore unreachable when every WRITE header carries a length of 1 to 16 and every READ
header 1 to 4. The lengths come from two requesters and pass through the ring host as follows.

.. list-table:: Sources of the request length
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Length
   * - Session context (``jlb_sched_ctx``)
     - The payload count for its WRITEs (3, 16, 3, 5, 2, 1 and 1 words), and ``MaxReadLen`` or 1
       for its two READs
   * - Unlock engine (``jlb_auth_engine``)
     - Always 1 for a ring access
   * - Ring host builder (``jlb_snet_host_tx``)
     - Copies the channel command's length into a new header and into its window entry, and the
       window entry's length into a resend header
   * - Host window (``jlb_snet_host_window``)
     - Stores the length at allocation and offers it with a resend

The host frames a request by its length and ignores the last flag. The requester proofs
therefore check the requester's own last flag against the length (the rules of ``a_last_first``
and ``a_last_payload`` in the host checker), which shows that exactly as many payload beats as
the length follow each WRITE command. Every proof asserts the unit's reset in the first cycle
and leaves it and every other input free afterwards. The window proof watches one ``seq``,
taken as an input held constant by an assumption, because the front end of the proofs gave a
constant declared in the harness a free value in every cycle. In the builder proof a channel beat counts as taken on
``host_chan_req_ready`` alone, because free inputs can drop valid under a selected request,
which the channel rules forbid (``a_req_held`` in the host checker).

The proofs leave out the following, which is checked in simulation or is out of scope:

* The scheduler and the unlock wrapper connect the channels directly, except that the unlock
  wrapper gates valid with the controller reset, while the engine's reset arrives two cycles
  later. A request cut by that reset is not covered.
* The window proof assumes that the builder allocates only into a window with room. The host
  checker's ``a_window_depth`` fails if it does not.
* The payload count on the ring is checked against the header by ``a_ring_len`` in the host
  checker, in simulation only.
* The ring nodes forward headers unchanged. A header corrupted such that its CRC still passes is
  out of scope.

Each proof was shown to fail on a copy of the design with a planted fault: a configuration WRITE
of length 0 or a last flag one beat early in the context, a READ of length 0 in the unlock
engine, a header or window entry length changed in the builder, and a resend that reads the
neighbouring slot's length in the window. A READ of length 5 for the fail log in the context
was not found by ``abc pdr`` within the run limit, and a 40-step bounded run found it at step
31. In the
simulator, a builder whose new header length is wrong fails ``ring_random_clean_1`` on
``a_new_header``, and an unlock READ of length 2 fails ``auth_ring_access`` on
``a_ring_req_last``. None of these runs is committed.

The endpoint link checker has no cover point for ``RESP_BAD_LEN``, because the code is
unreachable by design. A comment at its place names the four proofs.

March Engine and Repair Chain Proofs
------------------------------------

Three proofs cover the March engine and the repair chain controller. They are listed below.

.. list-table:: March engine and repair chain proofs
   :header-rows: 1
   :widths: 24 76

   * - Proof
     - Harness and properties
   * - ``mbist_address_order``
     - ``jlb_mbist`` with one memory of up to 4 words, one background and a free algorithm of up
       to 3 elements of up to 2 operations, started once after reset. Every operation falls on
       the address of its visit in element order, in the element's address order, with the
       element's write or read. Each word is visited once per element, and each element ends
       after all words. The run ends only after every element has passed. Bounded model check,
       depth 40, which holds a whole run of at most 24 operations, the select cycle and the
       drain.
   * - ``bisr_update``
     - ``jlb_bisr`` with an 8-bit image and a free length, the readback seen at the chain ports.
       The update strobe is pulsed only at the end of a session that was not aborted, after
       exactly twice the length in shift cycles, when every bit of the second pass returned the
       image bit of its shift cycle, and never together with a shift. ``abc pdr``, unbounded.
   * - ``mbist_count_saturate``
     - ``jlb_mbist_log`` alone, with its count width parameter ``FailReadsW`` set to 8 in
       place of the product's 24. The failing read count never decreases, grows by one for each
       logged failing read until it reaches its maximum and then holds it, and is zero after a
       clear. ``abc pdr``, unbounded.

The concurrent forms of these properties are ``a_element_first_address``, ``a_address_step``,
``a_element_last_address``, ``a_reads_saturate``, ``a_reads_count`` and ``a_reads_hold`` of
``jlb_mbist_chk`` and ``a_update_after_full_match``, ``a_update_single``,
``a_no_update_after_abort`` and ``a_shift_count`` of ``jlb_bisr_chk``. They run in the
``mbist_*`` and ``bisr_*`` tests, the memory cluster tests and the memory top-level tests.

The count reaches its maximum only after ``2^FailReadsW - 1`` failing reads, so a fault in the
saturation step is found only by a trace that long. At the product width of 24 bits a planted
fault was not found within 300 s, which is why the proof runs at 8 bits. The saturation step
compares with the all-ones value of the parameter and does not depend on the width otherwise.
To show that the proof finds such a fault, each fault below was applied to a copy of
``jlb_mbist_log.sv`` in a scratch folder under ``build/``, together with copies of the proof
files, and the proof was run there with ``sby`` as ``make formal`` runs it. The same proof on the
unchanged RTL passed in 2 s through ``dv/formal/run.sh``, run on a scratch copy that held this
proof alone. The machine was shared, at a load average of 16 to 19 on eight cores. The runs
are not committed.

.. list-table:: Planted faults in the saturation step
   :header-rows: 1
   :widths: 44 10 26 20

   * - Fault in the copy
     - Width
     - Result
     - Time
   * - None
     - 8
     - pass
     - 2 s to 3 s
   * - None
     - 24
     - pass
     - 34 s
   * - Count wraps: ``fail_read && (reads_q != ReadsMax)`` becomes ``fail_read``
     - 8
     - fail at step 258
     - 14 s
   * - Count stops one short: ``ReadsMax`` becomes ``ReadsMax - 1'b1`` in that condition
     - 8
     - fail at step 257
     - 10 s
   * - Count wraps
     - 12
     - fail
     - 89 s
   * - Count wraps
     - 16
     - no result, stopped
     - 300 s

LOS Sequence
------------

``seq_los`` proves ``jlb_seq`` alone in LOS with a harness in ``dv/formal/seq``. The
configuration is free within ``L`` of 1 to 3, ``D`` of 1 or 2, ``S`` of 0 to 2, up to three
patterns, windows of up to two patterns and a reseed every one or two patterns. Seeds, goldens,
pops, START and abort are free in every cycle, so waits fall wherever the sequencer allows them.
Reset is asserted in the first cycle only. The harness follows the domain ports as the
sequencer checker does and holds its properties, listed in `Proof Results`_, as immediate
assertions. The proof is a bounded model check with ``smtbmc`` and bitwuzla to depth 30, which
covers the reset cycle, START, the lead-in and three whole patterns at the longest setting
(``L`` of 3, ``D`` of 2, ``S`` of 2), so the pattern time is checked at least twice at every
setting. Four faults planted in copies of the sequencer each failed the proof: a capture two
cycles after the launch, a launch pulse followed by its ``D-1`` divider cycles, scan enable low
in the last settle cycle, and one extra settle cycle. The copies are not committed.

Properties in Simulation
------------------------

The checkers below hold the proofs' properties in concurrent form, in a section of their own.

.. list-table:: Proof properties in the checkers
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Assertions
   * - ``jlb_sched_chk``
     - ``a_admit_budget_in_force`` (held weight and ``BUDGET`` of the decision cycle),
       ``a_held_after_start``, ``a_start_when_idle`` and ``a_held_not_idle`` (the context model
       of the proof), ``a_admit_in_program_order`` and ``a_skip_in_program_order`` against a
       copy of the fetched descriptors, ``a_admit_in_time`` (five cycles under an unchanged
       budget), ``a_req_served`` and ``a_req_last`` for every domain channel (the request
       lengths), and ``a_admit_launch_rule``, ``a_admit_memory_launch_clear``,
       ``a_launch_skip_error`` and ``a_launch_skip_pulse`` (the launch rule)
   * - ``jlb_seq_chk``
     - ``a_los_capture_after_launch``, ``a_los_capture_follows_launch``,
       ``a_los_scan_en_low_at_capture``, ``a_los_wait_after_settle``, ``a_pattern_time`` and
       ``a_abort_next_cycle`` for the LOS sequence
   * - ``jlb_cmp_chk``
     - ``a_chain_error_seen``: a second compactor sees the sample with one or two chains
       inverted, walking over every chain and distance, and must differ when those chains are
       unmasked. ``a_misr_linear``: two more signature registers take the compacted stream XOR
       a xorshift64 error stream and the error stream alone, and the window snapshots must add
       up.
   * - ``jlb_cdc_hs_chk``
     - ``a_src_quiet_under_capture``, ``a_take_once`` (across clocks, simulation only),
       ``a_src_drop_at_peer_reset`` for the loss property, ``a_no_wedge`` (96 edges of each
       clock with both sides out of reset) for the progress property
   * - ``jlb_auth_chk``
     - ``a_no_unlock_in_lockout``, ``a_no_run_in_lockout``, ``a_idle_in_lockout`` (no
       attempt runs while locked out), and ``a_ring_req_served`` and ``a_ring_req_last`` (the
       request lengths)
   * - ``jlb_snet_ring_chk``
     - ``a_apply_own_node`` (a write starts only for a packet with the endpoint's own ``dst``,
       op WRITE and a good CRC), ``a_apply_once_in_order`` (the applied write's ``seq`` is the
       expected one), ``a_apply_when_due`` (a good in-sequence write is applied),
       ``a_expected_seq`` (the link's expected sequence number equals the checker's own) and
       ``a_ring_queue_depth``
   * - ``jlb_snet_host_chk``
     - ``a_cpl_in_order`` (a completion carries the op of the oldest outstanding request of its
       channel) and ``a_cpl_error_clean`` (a failed request completes with ``RESP_OK`` and no
       data), in its ring delivery section. ``a_new_header`` for every channel, ``a_take_ready``
       and ``a_resend_header`` for every domain, ``a_header_source``, ``a_alloc_len``, and
       ``a_resend_len`` for every domain against a table of the length allocated with each
       ``seq`` (the request lengths), on the builder and window signals of the host

``a_admit_within_budget`` of the scheduler checker adds the admitted weight to the weight held
in the start-pulse cycle and compares the sum with ``BUDGET`` of the decision cycle, one cycle
earlier, as ``a_admit_budget_in_force`` does. ``top_budget_race`` lowers ``BUDGET`` in a decision
cycle, and both hold.

Proof Counterexample
--------------------

``iso_safety`` fails ``a_reset_after_iso_ack`` when the reset handshake of ``jlb_iso`` may start
after the isolation acknowledge is lost, which the case below shows. ``jlb_iso`` therefore starts
the reset handshake only while the isolation acknowledge is still seen.

.. list-table:: Power-down during a restore
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Description
   * - Stimulus
     - The controller is in ``ISO_WAIT`` and sees ``dom_iso_ack`` high. ``dom_pwr_on`` falls,
       and the powered-down domain drops ``dom_iso_ack`` while ``dom_iso_req`` is still high.
       ``ep_iso_restore_req`` is high.
   * - Expected
     - ``dom_rst_req`` stays low, because the isolation acknowledge is no longer seen.
   * - Seen
     - The state machine keeps running for four cycles until the synchronized power-down
       reaches it. It passes through ``ISOLATED`` and ``RST_START`` and raises ``dom_rst_req``
       in the cycle in which the controller reset takes effect, although the isolation
       acknowledge was seen low in the cycle before. The next cycle clears it.


Not Proved
----------

Ring delivery is proved only to the depths of `Ring Delivery`_ and only for one-word WRITEs, and
completion within a bound after corruption stops is not proved. The standing form of the budget
rule was not decided (`Power-Budget Admission`_). The compactor is proved with an all-zero good
response only (`Compaction and MISR`_). The request length proofs leave out a request cut by the
unlock unit's reset and rest on the window room and ring payload checks of simulation
(`Request Lengths`_). The LOS sequence is proved only to depth 30 and only for ``L`` up to 3,
``D`` up to 2 and three patterns (`LOS Sequence`_). The chain pairing is proved only to depth 32,
with two chains carrying data and the endpoint's behaviour assumed (`Chain Pairing Proof`_).


RTL Coverage
============

Coverage Measurement
--------------------

Line and branch coverage of the RTL is measured with Verilator 5.052 by ``make coverage``,
which calls ``dv/coverage/run.sh`` with its build folder. The simulator used by ``make test``
counts no line or branch coverage, so every testbench is also built with Verilator for this
target.

Each testbench named in a ``tests.txt`` of ``dv/tb`` (common blocks, isolation control, ring,
unlock, domain cluster, memory BIST, top level, register block, fail log and compare unit) is built
once, and every simulation line of its list is run with its own seed (``+verilator+seed+N``),
plusargs and ``+casedir``. The cases of an area are generated first by its ``gen.sh``, exactly as
the test runner does. Lines of the form ``<name> cmd ...`` are checks of the models, not
simulations, and are not run here. Every run writes its own coverage data. The data of the runs
that pass are merged with ``verilator_coverage``, which also writes annotated sources into the
build folder. A failed run is reported and fails the target, and its data are left out of the
merge.

Every coverage point of the shipped design (``rtl/top/top.f``, ``jlb_top``) must be listed, so
that a file that no testbench reaches counts as uncovered instead of dropping out of the
figures. The top-level testbench compiles the whole shipped list and holds an instance of
``jlb_top``, so each of its runs lists every such point. The runner checks this from the file
lists and the instance, and requires at least one passing run of such a testbench. Only when no
testbench holds the shipped top is it built alone and run once without stimulus.

Builds, case generation and runs share a budget of cores, ``COVERAGE_JOBS`` (by default the
number that ``nproc`` reports). Verilation takes one core. The C++ compile of a testbench that
holds a whole domain (cluster and top level) takes the whole budget, and that of the others two
cores. Those large testbenches and their runs are served first, because they end the target,
and the two runs of over two minutes (``top_mem_big`` and ``top_faults300``) start ahead of
every other run. A request at the head of the queue waits for enough free cores, so a large
compile is never starved by short runs.

Only files under ``rtl/`` are counted. Checkers (``rtl/chk``) and testbench files are left out.
A point is counted once for its place in the source, with the hits of all instances added.

.. list-table:: Counted items
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Definition
   * - Line
     - A source line of a statement inside a procedural block or function. It is covered when
       the block that holds it has run at least once. Continuous assignments, instances and
       declarations carry no line, so structural files (``jlb_top``, ``jlb_domain``,
       ``jlb_dp``, ``jlb_ep``, ``jlb_auth``) and the packages have none.
   * - Branch
     - Each arm of an ``if`` (including an absent ``else``) and each side of a ``?:`` inside a
       procedural block. It is covered when taken at least once. Verilator counts the items of
       a ``case`` as lines, so an item that is never taken shows as an uncovered line.
   * - Cover point
     - A labelled ``cover property`` in a checker, or in a testbench file of the coverage builds
       (the in-run monitor and the cover include of the top-level testbench). The hits of all
       instances of one label are added. It is hit when its count is above zero.

A unit is a folder of ``rtl/``. It passes when at least 90% of its lines and at least 90% of
its branches are covered after the exclusions of
`Coverage Exclusions`_. The script prints the figures of
every file and unit, a line ``N passed, N failed`` over the units, and writes
``<passed> <failed> 0`` to ``summary`` in the build folder. It exits non-zero when a unit is
below target, when an exclusion matches nothing, or when a case generation, a build or a run
fails. ``dv/coverage/report.py`` also fails the target when a cover point written in a checker
or in a testbench file of the test lists is absent from the merged data or has no hit, or when
a line of the merged data cannot be parsed.

Coverage Build
--------------

The builds use the options in the table below. No warning is switched off beyond those listed.

.. list-table:: Verilator options
   :header-rows: 1
   :widths: 36 64

   * - Option
     - Reason
   * - ``--main --exe --timing --assert``
     - Testbenches with delays and events, checkers enabled. The C++ is compiled by a separate
       ``make`` step, so that verilation and compile each take their own share of the cores
   * - ``--coverage-line --coverage-user``
     - Line and branch points, cover properties and covergroups
   * - ``--timescale 1ns/1ps``
     - Same default time unit as the simulator of ``make test``
   * - ``-Wno-fatal``
     - Any other warning is kept in the build log without stopping the build
   * - ``-Wno-ZERODLY``
     - Testbench delays are computed from plusargs
   * - ``-Wno-TICKCOUNT``
     - The unlock checker samples ``$past`` 34 cycles back on purpose
   * - ``-Wno-IMPURE``
     - The testbench tasks carry ``/*verilator no_inline_task*/`` and write module variables,
       which this warning reports. Verilator's timing analysis still finds those writes and
       evaluates the logic that reads them after the calling process resumes
   * - ``--x-assign fast --x-initial unique``
     - Uninitialized variables start at zero at run time. The cluster and top-level testbenches
       fail when started from all ones, so no other initial state is used here
   * - ``make -j``, ``OPT_FAST=-O1 OPT_SLOW=-O0``
     - Keeps the C++ compile of the larger testbenches short. The cores given to ``-j`` are
       those of `Coverage Measurement`_
   * - ``OPT_FAST=-O0`` (unlock and boot testbenches)
     - These testbenches run short cases, so their compile time outweighs their run time. The
       secrecy testbench keeps ``-O1``, because its one case runs about six times as long
       unoptimized

Verilator copies a task into every caller unless the task carries
``/*verilator no_inline_task*/``. Without it, the main process of a large testbench becomes a
single coroutine of up to 285,000 lines of C++, which takes the compiler minutes. The tasks of
those testbenches carry it, as do the two reference functions of the memory BIST testbench, so
that each is compiled once as a function of its own. Verilator refuses a blocking assignment in
such a function to a variable that a clocked process assigns without blocking, so a task that
makes one stays inline, and so do the tasks that call it from the main process. Every build
takes the same options, so the objects of Verilator's run-time library are compiled by the
first build and copied into the others.

Every checker of ``rtl/chk`` is bound in every build that holds its unit, so its assertions
run and its cover points are counted. Checkers that a testbench's own list leaves out are added
for coverage. The ring testbench gets the ring host, node and endpoint link checkers, and the
domain cluster testbench gets the endpoint, datapath, isolation, ring, common block and memory
BIST checkers. The top-level list holds the memory BIST, repair chain and domain checkers
itself. A checker that a list already holds is not added a second time. The sequencer checker is
part of the cluster and top-level builds.

The coverage flow builds each testbench once for all its cases.

Coverage Exclusions
-------------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as the file, a line, a
line range or a ``/pattern/`` on the source text, and the reason. A pattern or line that starts
a block leaves out the whole block. An entry that matches nothing fails the target. The entries
are listed in the table below.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 22 48

   * - File
     - Lines
     - Reason
   * - ``jlb_auth_engine.sv``, ``jlb_cdc_hs.sv``, ``jlb_iso.sv``, ``jlb_ep_session.sv``,
       ``jlb_seq.sv``, ``jlb_sched_ctx.sv``, ``jlb_sched_prog.sv``
     - ``default`` arm of each state case
     - The state register is reset to a named state and loaded only with named states, so the
       arm is reached only from a corrupted register
   * - ``jlb_auth_tap.sv``
     - ``default`` arm of the TAP state case
     - All 16 encodings of the TAP state are named, so the arm can never be taken
   * - ``jlb_cmp_compactor.sv``
     - ``output_chains`` function
     - Builds a constant from the column table during elaboration and never runs in simulation
   * - ``jlb_regs.sv``
     - ``cfg_mask`` and ``cfg_reset`` functions
     - Called only with a constant register index, so the simulator folds each call into a
       constant and the bodies never run
   * - ``jlb_mbist.sv``, ``jlb_bisr.sv``
     - ``default`` arm of each state case
     - The state register is reset to a named state and loaded only with named states, so the
       arm is reached only from a corrupted register
   * - ``jlb_mbist.sv``
     - Select with a memory or background enable of zero
     - The endpoint refuses a memory START with either enable zero, so the engine never starts
       with an empty mask

Coverage Results
----------------

The figures below were measured by ``make coverage`` in the final run of release 1.4.1
(`Release Runs`_), over every test list named in `Coverage Measurement`_ and with the exclusions
applied. The target passed and took 867 s. All 501 simulation runs passed. The testbench tasks
of the coverage builds are compiled as functions of their own, and the files of the secrecy
build at ``-O1`` (`Coverage Build`_). The coverage of each unit is listed below.

.. list-table:: Line and branch coverage per unit (make coverage)
   :header-rows: 1
   :widths: 12 30 18 18 22

   * - Unit
     - Contents
     - Lines
     - Branches
     - Result
   * - ``auth``
     - Unlock
     - 99.5% (371/373)
     - 93.2% (136/146)
     - pass
   * - ``common``
     - Common blocks
     - 100% (67/67)
     - 100% (64/64)
     - pass
   * - ``dp``
     - Datapath
     - 100% (174/174)
     - 100% (126/126)
     - pass
   * - ``ep``
     - Domain endpoint
     - 97.2% (560/576)
     - 98.0% (243/248)
     - pass
   * - ``iso``
     - Isolation control
     - 100% (103/103)
     - 100% (30/30)
     - pass
   * - ``mbist``
     - Memory BIST and repair chain
     - 100% (260/260)
     - 100% (78/78)
     - pass
   * - ``sched``
     - Scheduler and registers
     - 97.0% (840/866)
     - 98.4% (500/508)
     - pass
   * - ``snet``
     - Ring host and node
     - 100% (400/400)
     - 99.6% (237/238)
     - pass
   * - Total
     -
     - 98.4% (2775/2819)
     - 98.3% (1414/1438)
     -

Every unit meets the 90% target. The group files are counted with their units:
``jlb_sched_group`` 99.0% of lines and 97.7% of branches, ``jlb_sched_beat_tx``,
``jlb_sched_pair`` and ``jlb_sched_ctx_pkt`` 100% and 100%. ``jlb_sched_ctx_fetch`` has 80.6% of
its lines, because its bit-serial CRC functions run only at elaboration, to build the constant
matrices of the repair entry check, and the coverage build counts their lines as never run. The
16 entries of `Coverage Exclusions`_ leave out 58 lines. The files of failing-chain capture are at ``jlb_cmp_chain``
100% and 100%, ``jlb_sched_drain`` 100% and 96.4%, ``jlb_regs_chainlog`` 100% and 100%, and
``jlb_ep_regs`` 93.6% and 98.5%. All 282 cover points were hit (`Cover Points`_, `Chain Cover
Points`_).

The ``top`` folder holds only instances and continuous assignments, so it has no line or branch
of its own and does not appear as a unit. The model checks ``cluster_model_checks`` and
``auth_present_model`` are not simulations and are not run by the coverage build.

Cover Points
------------

The test plan's cover points are the labelled ``cover property`` statements in the Cover points
section of each checker. There are 244, one for each feature, mode and corner case of the
requirements and the interface specification that a checker can observe. The 101 of logic BIST,
the ring, the scheduler and the unlock unit are listed first, the 62 of memory BIST and repair
loading follow in `Memory BIST Cover Points`_, the 65 of group sessions and of the first
SYNC and quiet time in `Broadcast Cover Points`_ and the 16 of launch-on-shift in `LOS Cover
Points`_. The testbenches hold no covergroup. ``make coverage`` also counts one cover property
of the top-level testbench's in-run monitor (``c_release_after_reset``) and the nine cover
points of its cover include, five of group sessions (`Group Tests`_) and four of LOS sessions
(`LOS Checks`_), 254 points in all. The points are listed below with tests that hit them. The
hit counts of a run are printed by ``make coverage``. These counts are those of release 1.3.
Release 1.4 adds the 27 cover points of `Chain Cover Points`_. The table also holds
``c_entry_dropped_fail_log_clear`` of ``jlb_regs_chk``, which is not among these counts, so the
checkers and the top-level testbench hold 282 points in all.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 18 30 22

   * - Point
     - Checker
     - Covers
     - Hit by
   * - ``c_unlock``
     - ``jlb_auth_chk``
     - Passing unlock attempt
     - ``auth_unlock_1``, ``top_auth_unlock``
   * - ``c_wrong_response``
     - ``jlb_auth_chk``
     - Failing attempt
     - ``auth_wrong_response``
   * - ``c_lockout``
     - ``jlb_auth_chk``
     - Third failure, lockout
     - ``auth_lockout``
   * - ``c_attempt_in_lockout``
     - ``jlb_auth_chk``
     - Response arriving in lockout (dropped without a computation)
     - ``auth_lockout``
   * - ``c_attempt_in_session``
     - ``jlb_auth_chk``
     - Unlock computation while a program runs
     - ``auth_unlock_busy``, ``top_auth_unlock``
   * - ``c_ring_access``
     - ``jlb_auth_chk``
     - External ring request accepted
     - ``auth_ring_access``, ``top_tester_session``
   * - ``c_window_cumulative``, ``c_window_reset``
     - ``jlb_cmp_chk``
     - Window snapshot in each window mode
     - ``cluster_reseed``, ``cluster_timing_*``, top-level tests
   * - ``c_window_pass``, ``c_window_fail``
     - ``jlb_cmp_chk``
     - Window compare equal and different
     - ``cluster_timing_l1``, ``cluster_fault_fail``
   * - ``c_golden_late``
     - ``jlb_cmp_chk``
     - Window signature waiting for its golden entry
     - ``cluster_late_seed``
   * - ``c_fail_overflow``, ``c_fail_after_overflow``
     - ``jlb_cmp_chk``
     - First failing window finding the fail log full, and later ones
     - ``cluster_fault_overflow``, ``cluster_fault_drain``
   * - ``c_abort_drops_snapshot``
     - ``jlb_cmp_chk``
     - Abort with a signature waiting for its golden entry
     - ``cluster_abort_states``
   * - ``c_push_and_pop``
     - ``jlb_cmp_fail_fifo_chk``
     - Push and remove of the fail log in one cycle
     - ``cov_fail_fifo_1``, ``cov_fail_fifo_2``
   * - ``c_full``, ``c_clear_not_empty``
     - ``jlb_cmp_fail_fifo_chk``
     - Fail log full, START with entries left
     - ``cluster_fault_overflow``, ``cluster_abort``
   * - ``c_full``, ``c_push_and_pop``, ``c_flush_not_empty``
     - ``jlb_ep_buf_chk``
     - Buffer full, push and pop in one cycle, flush with entries
     - ``cluster_timing_*``, ``top_link_s0_w1``, ``cluster_abort``
   * - ``c_abort_in_isolate``, ``c_abort_in_run``, ``c_abort_in_drain``,
       ``c_abort_in_restore``
     - ``jlb_ep_chk``
     - Abort in each session state after START
     - ``cluster_abort_states`` (all four), ``top_abort_start_late``, ``cluster_abort``
   * - ``c_verdict_pass``, ``c_verdict_fail``, ``c_verdict_abort``, ``c_verdict_error``
     - ``jlb_ep_chk``
     - Each verdict
     - ``cluster_timing_l1``, ``cluster_fault_fail``, ``cluster_abort``, ``top_rst_stuck``
   * - ``c_rx_write``, ``c_rx_read``, ``c_rx_sync``
     - ``jlb_ep_link_chk``
     - Each request op taken
     - Ring tests
   * - ``c_rx_crc_write``, ``c_rx_crc_read``, ``c_rx_crc_sync``
     - ``jlb_ep_link_chk``
     - CRC error on each request op
     - ``ring_random_crc_*``, ``ring_random_storm_*``
   * - ``c_tx_status``, ``c_tx_nack``, ``c_tx_rdata``
     - ``jlb_ep_link_chk``
     - Each response op sent
     - Ring tests, ``ring_random_storm_1``
   * - ``c_code_ok``, ``c_code_bad_addr``, ``c_code_refused``
     - ``jlb_ep_link_chk``
     - Response codes sent
     - Ring tests, ``ring_codes_1``, ``top_abort_start``
   * - ``c_code_overflow``, ``c_code_busy``
     - ``jlb_ep_link_chk``
     - Response codes sent
     - ``cluster_codes``
   * - ``c_slots_full``
     - ``jlb_ep_link_chk``
     - All four transmit slots in use
     - ``ring_queue_full_1``, ``ring_queue_full_2``
   * - ``c_status_waits``
     - ``jlb_ep_link_chk``
     - STATUS waiting behind a ready slot
     - Ring tests
   * - ``c_timeout_iso_ack``, ``c_timeout_rst_ack_low``, ``c_timeout_rst_ack_high``,
       ``c_timeout_rst_ack_fall``, ``c_timeout_release``
     - ``jlb_iso_chk``
     - Each handshake timeout (``ISO_WAIT``, ``RST_START``, ``RST_ASSERT``,
       ``RST_RELEASE``, ``REL_WAIT``)
     - ``iso_late_iso_ack``, ``iso_rst_ack_high``, ``iso_rst_ack_stuck``,
       ``iso_rst_ack_no_fall``, ``iso_late_release``
   * - ``c_boot_isolated``, ``c_power_off_isolated``
     - ``jlb_iso_chk``
     - Controller reset while isolated, power loss while isolated
     - ``iso_rst_n_pulse``, ``iso_pwr_glitch``
   * - ``c_apb_error``, ``c_parity_error``, ``c_irq``, ``c_alarm``, ``c_inject_done``
     - ``jlb_regs_chk``
     - APB error response, parity error, interrupt, alarm, error injection
     - ``regs_apb_rules``, ``regs_parity``, ``regs_inject_verdict``
   * - ``c_entry_dropped_fail_log_clear``
     - ``jlb_regs_chk``
     - Entry dropped on a full fail log while ``INT_STATUS.FAIL_LOG`` is clear
     - ``regs_fail_log_int``, ``top_log_drop_int`` (2 hits in the final coverage run)
   * - ``c_trigger_sw``, ``c_trigger_key_off``
     - ``jlb_sched_chk``
     - Program started by software and by key-off
     - ``top_sw_start``, ``top_keyoff_one``
   * - ``c_trigger_key_on``, ``c_trigger_timer``, ``c_key_on_aborts_key_off``,
       ``c_start_refused``
     - ``jlb_sched_chk``
     - Program started by key-on and by the timer, key-on aborting a key-off program, a start
       refused
     - ``top_keyon_base``, ``top_keyon_abort``, ``top_timer_overrun``, ``top_sw_refused``
   * - ``c_program_abort``, ``c_axi_error``
     - ``jlb_sched_chk``
     - Program abort, AXI read error
     - ``top_abort_start``, ``top_slverr_desc``
   * - ``c_budget_wait``
     - ``jlb_sched_chk``
     - Descriptor held back by the budget until weight is released
     - ``top_budget_four``, ``top_pwr_glitch``
   * - ``c_skip_too_heavy``
     - ``jlb_sched_chk``
     - Descriptor heavier than the budget, skipped
     - ``top_skip_heavy``
   * - ``c_skip_unpowered``
     - ``jlb_sched_chk``
     - Descriptor for a powered-down domain, skipped
     - ``top_skip_unpowered``
   * - ``c_skip_invalid``
     - ``jlb_sched_chk``
     - Descriptor with P, W or R zero, skipped
     - ``top_skip_invalid``
   * - ``c_four_sessions``
     - ``jlb_sched_chk``
     - All four domains holding weight
     - ``top_keyoff_all``, ``top_credit_stall``
   * - ``c_budget_drop_at_start``
     - ``jlb_sched_chk``
     - ``BUDGET`` lowered at the edge that ends a decision cycle, while no weight is held
     - ``sched_budget_drop_idle``
   * - ``c_divider_1`` to ``c_divider_8``, ``c_settle_0`` to ``c_settle_2``
     - ``jlb_seq_chk``
     - Session started with each divider and settle value
     - ``cluster_timing_*``
   * - ``c_late_seed_stall``, ``c_snapshot_stall``
     - ``jlb_seq_chk``
     - Wait for a late seed, wait for a golden entry
     - ``cluster_late_seed``, ``top_reseed_stall``
   * - ``c_window_on_last``
     - ``jlb_seq_chk``
     - Completed session whose last pattern closes a full window after earlier windows
     - ``cluster_timing_*``
   * - ``c_abort_lead``, ``c_abort_wait``, ``c_abort_shift``, ``c_abort_capture``,
       ``c_abort_trail``
     - ``jlb_seq_chk``
     - Abort first seen in each busy sequencer state
     - ``cluster_abort_states`` (all five), ``cluster_abort``, ``top_abort_shift``
   * - ``c_crc_status``, ``c_crc_nack``, ``c_crc_rdata``
     - ``jlb_snet_host_chk``
     - CRC error on each response op at the host
     - ``ring_dr2_*``, ``ring_random_storm_*``
   * - ``c_timeout_write``, ``c_timeout_read``, ``c_timeout_sync``
     - ``jlb_snet_host_chk``
     - Response timeout with each request op oldest in its window
     - ``ring_random_storm_*``, ``ring_random_resend_1``, ``ring_model_m4_1``
   * - ``c_link_error``, ``c_undeliverable``, ``c_power_loss``
     - ``jlb_snet_host_chk``
     - Attempt limit reached, packet to no node, domain power loss
     - ``ring_attempt_limit_*``, ``ring_undeliverable_1``, ``ring_power_*``
   * - ``c_bypass_powered_down``, ``c_insert_held``, ``c_fifo_used``
     - ``jlb_snet_node_chk``
     - Traffic through a powered-down node, insertion held by passing traffic, insertion FIFO
       in use
     - ``ring_power_*``, ``ring_throughput_1``

A push to a full endpoint buffer is not a cover point. The register block refuses such a write
with ``RESP_OVERFLOW`` before it reaches the buffer, and ``ep_buf_push_full`` proves that
neither buffer is ever pushed while full (`Endpoint Buffers`_).

Some points count cycles rather than events. The verdict points hold for every cycle a session
sits in ENDED, and ``c_four_sessions`` counts cycles with all four weights held.
``c_window_on_last`` is checked at the end of a completed session from its settings (P a
multiple of W, more than one window), not at the boundary cycle itself. ``cluster_abort_states``
places its aborts by cycle count from the isolation acknowledge, so a change of the design's
latencies can move an abort into a neighbouring state and leave a point missed, which ``make
coverage`` then reports.

Three points need a directed case. ``RESP_BAD_LEN`` sent by an endpoint has no point, because
it is unreachable by design (`Request Lengths`_). ``c_slots_full`` needs four RDATA or NACK
queued at one endpoint, which ``ring_queue_full_1`` reaches at endpoint 3 and
``ring_queue_full_2`` at endpoint 0 (`Ring Tests`_). The coverage data merges ``c_slots_full``
over the four endpoints. ``c_skip_invalid`` needs a descriptor with P, W or R zero, which
``top_skip_invalid`` gives with a pattern count of 0.

Memory BIST Cover Points
~~~~~~~~~~~~~~~~~~~~~~~~

The cover points of memory BIST and repair loading are listed below by checker. All of them
are hit in ``make coverage``.

.. list-table:: Memory BIST and repair cover points
   :header-rows: 1
   :widths: 18 42 40

   * - Checker
     - Points
     - Covers
   * - ``jlb_mbist_chk``
     - ``c_element_up``, ``c_element_down``, ``c_element_eighth``, ``c_operation_sixth``
     - Both address orders, the eighth element and the sixth operation of an element
   * - ``jlb_mbist_chk``
     - ``c_op_read_0``, ``c_op_read_1``, ``c_op_write_0``, ``c_op_write_1``
     - Reads and writes of the background and of its inverse
   * - ``jlb_mbist_chk``
     - ``c_bg_solid``, ``c_bg_checker``, ``c_bg_row_stripe``, ``c_bg_col_stripe``
     - Each background
   * - ``jlb_mbist_chk``
     - ``c_latency_1`` to ``c_latency_4``
     - A read at each read latency
   * - ``jlb_mbist_chk``
     - ``c_fail_memory``, ``c_fail_background``, ``c_fail_element``, ``c_fail_operation``,
       ``c_fail_address``, ``c_fail_upper_bits``
     - A fail record with a non-zero value in each field, and failing bits in the upper half
       of the word
   * - ``jlb_mbist_chk``
     - ``c_fail_log_full``, ``c_fail_overflow``, ``c_fail_after_overflow``, ``c_fail_remove``,
       ``c_push_meets_remove``, ``c_full_read_meets_remove``
     - Full log, a failing read that finds it full, failing reads after the overflow, a remove,
       and a remove that meets a push or a failing read on a full log
   * - ``jlb_mbist_chk``
     - ``c_abort_select``, ``c_abort_ops``, ``c_abort_drain``, ``c_abort_finish``,
       ``c_abort_read_in_flight``, ``c_start``
     - Abort in each engine state and with a read in flight, and a start without abort
   * - ``jlb_bisr_chk``
     - ``c_update``, ``c_readback_mismatch``, ``c_done_after_mismatch``, ``c_length_one``,
       ``c_length_max``
     - Update strobe, a wrong readback bit, a session that ends on a mismatch, and updates of
       chains of length 1 and 512
   * - ``jlb_bisr_chk``
     - ``c_abort_load``, ``c_abort_first_pass``, ``c_abort_check_pass``, ``c_abort_tail``
     - Abort in each controller state
   * - ``jlb_domain_chk``
     - ``c_mem_test``, ``c_rep_update``
     - A memory read with test enable high and a repair update at the domain ports
   * - ``jlb_ep_chk``
     - ``c_memory_pass``, ``c_memory_fail``, ``c_memory_abort``, ``c_repair_pass``,
       ``c_repair_fail``
     - MEMORY and REPAIR sessions by verdict
   * - ``jlb_iso_chk``
     - ``c_repair_done_set``, ``c_repair_done_clear``, ``c_repair_done_set_and_clear``
     - The repair-loaded flag set, cleared, and set and cleared in one cycle
   * - ``jlb_regs_chk``
     - ``c_repair_req``, ``c_repair_failed``
     - A software repair request and a failed repair event
   * - ``jlb_sched_chk``
     - ``c_repair_fuse_wait``, ``c_repair_req_reset``, ``c_repair_req_power``,
       ``c_repair_req_software``, ``c_repair_crc_mismatch``, ``c_memory_wait_repair``,
       ``c_memory_skip_unrepaired``
     - A repair waiting for fuse shadow valid, repair requests raised by a reset, a power
       return and software, a repair entry with a bad CRC, and a MEMORY descriptor that waits
       for a repair or is skipped as unrepaired

Broadcast Cover Points
~~~~~~~~~~~~~~~~~~~~~~

The cover points of group sessions and of the first SYNC and quiet time are listed below by
checker. All of them are hit in ``make coverage``.

.. list-table:: Broadcast cover points
   :header-rows: 1
   :widths: 18 42 40

   * - Checker
     - Points
     - Covers
   * - ``jlb_snet_node_chk``
     - ``c_group_delivered_removed``, ``c_group_delivered_passed``, ``c_group_passed_other``,
       ``c_group_passed_powered_down``, ``c_group_inserted_around``
     - A group header at the highest powered member, at a lower member, at a node outside the
       mask and at a powered-down member, and a group word passing during an insertion
   * - ``jlb_ep_link_chk``
     - ``c_rx_gsync``, ``c_rx_gwrite_applied``, ``c_rx_gwrite_duplicate``,
       ``c_rx_gwrite_out_of_seq``, ``c_rx_crc_group``, ``c_rx_gwrite_multi_word``,
       ``c_tx_nack_group_ack``, ``c_rx_write_unsynced``, ``c_rx_read_unsynced``,
       ``c_rx_gwrite_unsynced``, ``c_rx_gwrite_unsynced_seq0``
     - Each group receive case, a multi-word GWRITE, a NACK carrying a non-zero group
       acknowledgement, and a WRITE, READ and GWRITE arriving before the first SYNC or GSYNC
       of its stream, the GWRITE also with the expected ``seq``
   * - ``jlb_ep_regs_chk``
     - ``c_seed_push_discarded``, ``c_golden_push_discarded``, ``c_group_push_applied``,
       ``c_member_cleared_by_write``, ``c_member_cleared_by_end``, ``c_group_repair_refused``
     - Group pushes discarded and applied, the member flag cleared by an own write and by
       ENDED, and a REPAIR START from the group stream
   * - ``jlb_ep_chk``
     - ``c_group_start``, ``c_go_in_wait_go``, ``c_go_ignored``, ``c_abort_in_wait_go``
     - A group START, GO in WAIT_GO, GO in another state, and an abort in WAIT_GO
   * - ``jlb_snet_host_chk``
     - ``c_gwrite_sent``, ``c_gsync_after_reset``, ``c_gsync_after_failure``,
       ``c_gsync_new_member``, ``c_gsync_power_return``, ``c_retire_1``, ``c_retire_2``,
       ``c_retire_3``, ``c_retire_4``, ``c_mask_change``, ``c_group_nack_resend``,
       ``c_group_timeout_resend``, ``c_group_failure``, ``c_group_power_flush``,
       ``c_group_returned``, ``c_group_stale_ack``, ``c_sync_held_by_quiet``,
       ``c_sync_at_quiet_end``
     - A GWRITE sent, a GSYNC after a reset, after a group failure, for a new member and after
       a member's power returns, retirement with one, two, three and four members, a new mask, a
       resend by NACK and by timeout, a group failure, a retirement flushed by a power loss, a
       group packet returning to the host, a stale acknowledgement, and a SYNC held back by the
       quiet time and one sent within 8 cycles of its end
   * - ``jlb_sched_chk``
     - ``c_group_config``, ``c_group_mask``, ``c_group_setup_block``, ``c_group_preload``,
       ``c_group_start``, ``c_group_go``, ``c_group_go_left``, ``c_group_refill``,
       ``c_group_two``, ``c_group_three``, ``c_group_four``, ``c_group_mask_change``,
       ``c_group_member_leaves``, ``c_group_one_member``, ``c_group_link_error``,
       ``c_group_axi_error``, ``c_group_power_loss``, ``c_group_skip_heavy``,
       ``c_group_skip_unpowered``, ``c_group_skip_lone``
     - Each group command (configuration, mask, setup block, preload, START, GO with every
       member and after a member left, refill), admission of two, three and four members, a
       command to a changed mask, a member leaving, a request to one remaining member, the three
       group errors, and the three reasons a group descriptor is skipped
   * - ``jlb_regs_chk``
     - ``c_group_link_saturated``
     - A group link failure with ``GROUP_LINK_ERRORS`` saturated

LOS Cover Points
~~~~~~~~~~~~~~~~

The cover points of the launch modes and the launch rule are listed below by checker, with the
tests written to hit them. ``make coverage`` hit every one of them (`Coverage Results`_).

.. list-table:: LOS cover points
   :header-rows: 1
   :widths: 18 30 30 22

   * - Checker
     - Points
     - Covers
     - Tests written to hit them
   * - ``jlb_seq_chk``
     - ``c_loc_settle_0``, ``c_loc_settle_2``, ``c_loc_divider_1``, ``c_loc_divider_above_1``
     - LOC sessions started with a settle of 0 and 2, a divider of 1 and above 1
     - ``cluster_timing_*``
   * - ``jlb_seq_chk``
     - ``c_los_settle_0``, ``c_los_settle_2``, ``c_los_divider_1``, ``c_los_divider_above_1``
     - The same in LOS
     - ``cluster_los_timing_*``
   * - ``jlb_seq_chk``
     - ``c_los_abort_launch``, ``c_los_abort_capture``
     - Abort first seen in a LOS launch cycle and in a LOS capture cycle
     - ``cluster_los_abort``, ``top_los_abort_launch``, ``top_los_abort_capture``
   * - ``jlb_ep_regs_chk``
     - ``c_start_scan_en_refused``
     - A START answered ``RESP_SCAN_EN``
     - ``cluster_scan_en_slow``, ``top_los_skips``
   * - ``jlb_sched_chk``
     - ``c_launch_skip_los``, ``c_launch_skip_settle_zero``, ``c_launch_skip_group_member``,
       ``c_launch_skip_memory``
     - A descriptor skipped for the launch rule: LOS on one domain, a settle of 0 on one
       domain, a group with one member lacking the property, and a MEMORY descriptor with the
       launch bit
     - ``sched_launch_skips``, ``top_los_skips``
   * - ``jlb_regs_chk``
     - ``c_launch_skip_saturated``
     - A launch skip with ``LAUNCH_SKIPS`` at 0xFFFF
     - ``regs_launch_regs``
   * - Cover include of ``tb_top``
     - ``c_top_los_wait``, ``c_top_los_settle0``, ``c_top_los_divider``, ``c_top_los_abort``
     - A LOS wait, a LOS pattern at settle 0, a LOS capture at a divider above 1, and an abort
       in a LOS session
     - ``top_los_late_seed``, ``top_los_stall_s0``, ``top_los_after_loc``,
       ``top_los_abort_launch``

Mutation Tests
==============

Mutant Draw
-----------

A mutant is a deliberate one-line fault in the RTL. Each mutant is applied to a copy of the
repository, never to the design itself, and run against one named test, which must fail. A
failure of any kind counts, the cycle watchdog included. The mutants measure whether the tests
would notice a real bug on the lines they were drawn from.

The lines were drawn once by ``scripts/mutants.py draw`` across the RTL units, with ``shuf`` fed
from a fixed seed so that the draw can be repeated. Package files are skipped, and so are
declarations, ports and comments. Half of the 30 lines are control lines (a condition, a state,
a handshake or an enable) and half are data lines. For each line one fault is picked from the
fixed list of operators below, among those that match the line.

.. list-table:: Fault operators
   :header-rows: 1
   :widths: 20 40 40

   * - Operator
     - Old
     - New
   * - eq-to-ne
     - ``==``
     - ``!=``
   * - ne-to-eq
     - ``!=``
     - ``==``
   * - and-to-or
     - ``&&``
     - ``||``
   * - or-to-and
     - ``||``
     - ``&&``
   * - lt-to-le
     - ``<``
     - ``<=``
   * - ge-to-gt
     - ``>=``
     - ``>``
   * - inc-to-dec
     - ``+ 1``
     - ``- 1``
   * - one-to-zero
     - ``1'b1``
     - ``1'b0``
   * - zero-to-one
     - ``1'b0``
     - ``1'b1``
   * - drop-not
     - ``!x``
     - ``x``
   * - drop-invert
     - ``~x``
     - ``x``
   * - xor-to-or
     - ``^``
     - ``|``
   * - bitand-to-or
     - ``&``
     - ``|``

Mutant Table
------------

The table ``dv/mutants.tsv`` holds one row per mutant, with the tab-separated columns listed
below. It was committed before any mutant was run.

.. list-table:: Mutant table columns
   :header-rows: 1
   :widths: 14 86

   * - Column
     - Meaning
   * - id
     - ``M01`` upwards, in the order drawn
   * - unit
     - RTL unit of the line (``snet``, ``ep``, ``dp``, ``sched``, ``iso``, ``auth``, ``common``,
       ``mbist``)
   * - file, line
     - Source file and line number
   * - kind
     - ``control`` or ``data``
   * - old, new
     - Text of the line before and after the fault, without indentation
   * - test
     - Name of the test that must fail, as listed in a ``tests.txt`` file

The table follows these rules:

* Rows are never removed or reordered, and later draws only add rows.
* A row leaves the table only if its mutant does not build or its line is gone. A row whose
  line has moved keeps its old and new text and gets the new line number.
* A survivor gets a test that kills it (a new test, or an existing one named in the test
  column), or is proved equivalent to the design.
* At most two rows in the whole table may be waived. A waiver is a line ``<id> <reason>`` in
  ``dv/mutants_waived.txt``. No row is waived.

The table holds 67 rows from six draws, all with the same seed and operators. Each draw
skipped the lines already in the table, and its rows were committed with their tests before any
of them was run. The draws are listed below.

.. list-table:: Mutant draws
   :header-rows: 1
   :widths: 14 52 34

   * - Rows
     - Lines drawn from
     - Lines
   * - M01 to M32
     - Every RTL unit
     - 30 rows, half control and half data, M31 and M32 drawn in place of the rows that left
   * - M33 to M40
     - The memory BIST unit (``jlb_mbist``, ``jlb_mbist_log``, ``jlb_mbist_fail_fifo``,
       ``jlb_bisr``) and the files it touches (``jlb_ep_regs``, ``jlb_ep_session``,
       ``jlb_iso``, ``jlb_sched_admit``, ``jlb_sched_ctx``, ``jlb_sched_ctx_fetch``,
       ``jlb_sched`` and ``jlb_regs``), with ``--files``
     - Four control and four data lines
   * - M41 to M48
     - The lines of the unit folders that group delivery and the March engine without copied
       state add or change, with ``--since`` (332 lines that match an operator, 133 of them
       control lines)
     - Four control and four data lines, none in the March engine or the repair chain
       controller
   * - M49 to M52
     - The scheduler lines of the shared request beat sender and of the rule that a member
       leaves the group in the cycle its ENDED or an error completion of its own channel
       arrives, with ``--since``
     - Two control and two data lines
   * - M53 to M60
     - The lines of the unit folders that the launch mode change adds or changes, with
       ``--since``
     - Four control and four data lines, one in the endpoint, six in the admission stage of
       the scheduler and one in the sequencer
   * - M61 to M70
     - The lines of the unit folders that failing-chain capture adds or changes
     - Five control and five data lines, eight in the scheduler folder and two in the
       datapath (`Chain Mutants`_)

``--since`` takes the line numbers from ``git diff -U0`` against a given revision, in the unit
folders, which hold neither the bound checkers nor ``jlb_top``. The rows that have left the
table are listed below, each because its line is gone.

.. list-table:: Rows that left the table
   :header-rows: 1
   :widths: 10 90

   * - Id
     - Line
   * - M18
     - Default of the header strobe in the host transmitter. The transmitter decodes whether a
       header is still wanted once per destination only. Its test ``ring_bad_dst_1`` stays in
       the ring list.
   * - M21
     - Quiet-period counter of the read manager, replaced by the count of outstanding read
       beats
   * - M44
     - Request valid of the group context, which the shared beat sender (``jlb_sched_beat_tx``)
       holds

A row whose line has moved gets the line number where its old text stands, found by matching
the file before and after the change. For M04 this matters, because its text occurs in several
reset branches and the run mutates the one nearest the given number. M29 stands at line 541 of
``jlb_sched_ctx.sv`` and M41 at line 96 of ``jlb_sched_group.sv`` by this rule. Every row holds
its old text at its line.

Mutant Runs
-----------

``make mutants`` runs the rows of the units named in ``MUTANT_UNITS`` of the Makefile
(``snet``, ``ep``, ``dp``, ``iso``, ``common``, ``auth``, ``sched`` and ``mbist``, so all 57
rows), ``MUTANT_JOBS`` of them at a time (the number of cores by default), against
the test lists of ``make test``. The test inputs are generated once for all rows, or taken from
the shared folder of ``make test``. The rows with an equivalence proof need no test inputs and
start first, beside the generation. For each row the
repository is copied into the build folder, the line is checked against its old text and
replaced by the new text, and ``scripts/run_tests.py`` runs the named test alone. The result of
each row is given below.

.. list-table:: Row results
   :header-rows: 1
   :widths: 22 78

   * - Result
     - Condition
   * - ``PASS`` killed
     - The named test failed.
   * - ``PASS`` waived
     - The row is listed in ``dv/mutants_waived.txt``. It is not run.
   * - ``PASS`` proved equivalent
     - The row has a proof ``dv/equiv/<id>.eqy`` and ``dv/equiv/run_equiv.py`` reports the
       designs equivalent.
   * - ``FAIL`` proof
     - The row has a proof and it did not succeed.
   * - ``FAIL`` survived
     - The test passed.
   * - ``FAIL`` not run
     - The line no longer holds its old text, or the test is not in the lists.

The run fails if any row fails.

Survivors
---------

The rows below survived the test first named for them. Each was resolved from the
specification, and the checks that kill them take their expected values from the
specification, never from the RTL.

.. list-table:: Resolution of the survivors
   :header-rows: 1
   :widths: 8 30 14 48

   * - Id
     - Fault
     - Resolution
     - How
   * - M04
     - The pending flag of a status change is held clear outside reset, so a change of the
       status word never makes a STATUS pending.
     - Killed by ``cluster_random0``
     - The cluster testbench requires the STATUS that reports ENDED to reach the host
       within 300 cycles of the fall of ``dom_iso_ack`` at the release, without a READ. The
       bound is the one the ring testbench uses from an applied WRITE to its STATUS.
   * - M08
     - The read request flag of a session context's fetch block is set in reset instead of
       cleared. It falls in the first cycle after the release, before any grant can take it.
     - Killed by ``top_short_preload``
     - Waived in release 1.2 because no port can observe it. The scheduler checker now asserts
       that no read request is raised while ``rst_n`` is low (``a_fetch_req_reset``), and the
       assertion is checked in reset as well. The waiver is removed.
   * - M17
     - The fill bit above the longest TAP data register is 1 instead of 0.
     - Proved equivalent
     - See `Equivalence Proofs`_.
   * - M24
     - The compare pulse flop resets to 1, which gives one compare pulse after every reset.
     - Proved equivalent
     - See `Equivalence Proofs`_.
   * - M27
     - A timeout in ``RST_START`` (reset acknowledge still high when the reset starts) moves to
       ``RST_FAIL`` without raising the error.
     - Killed by ``iso_rst_ack_high``
     - Isolation scenario ``rst_ack_high``. The domain raises ``dom_rst_ack`` after the
       isolation acknowledge and holds it. With timeout 3 the error must appear 48 to 72
       cycles after the restore request, which allows the 16T + 1 = 49 cycles of the timeout
       and the register and synchronizer delays. For 2,000 cycles the domain must stay
       isolated with ``dom_rst_req`` never raised. After the domain lets go, an ``rst_n``
       pulse must run exactly one reset and release the domain with no error.
   * - M30
     - ``trst_n`` queues a ring command instead of clearing the queue.
     - Killed by ``auth_trst``
     - After ``trst_n`` with TMS low at the first TCK edge, a RING_ACCESS scan must capture
       done, refused and link_error clear, UNLOCK_STATUS must show no ring request pending, and
       the external channel must see no beat. ``auth_tlr`` makes the same checks after a
       Test-Logic-Reset.
   * - M46
     - The room flag of every host window resets to 0, so in the first cycle after reset no
       destination can take a request. A request to a powered-down domain is then taken one
       cycle late, and every other first request waits for its SYNC anyway.
     - Killed by ``ring_host_group_first_take_1``
     - The row survives ``ring_host_group_reset_1``, whose first requests wait for their SYNC.
       Group host scenario ``first_take``. A WRITE to powered-down domain 2 offered through
       a reset must have beat 0 taken in the second cycle after the reset, and one offered to
       the idle builder one cycle after it is shown, as the host latency table of the interface
       specification gives for a powered-down destination, which is free, from the first cycle
       after reset.
   * - M48
     - The group flag of the endpoint's write port resets to 1, so it is high without a write
       word until the first edge after reset.
     - Killed by ``ring_group_reset_1``
     - The cluster benches bind no checkers, so ``cluster_group_reset_1`` cannot see the flag.
       The group ring bench binds the endpoint link checker, whose rule that the group flag is
       high only with a write word fails at the first edge after reset.
   * - M50
     - A session context leaves PRELOAD only while a packet is being sent, so a context whose
       preload ends between packets waits there for ever.
     - Killed by ``top_keyoff_one``
     - The row survives ``sched_memory_program``, whose MEMORY sessions skip PRELOAD.
       ``top_keyoff_one`` runs LOGIC sessions and ends at its cycle limit with the program still
       busy.
   * - M52
     - The request last flag of the beat sender is set in the cycles with no request valid.
     - Proved equivalent
     - See `Equivalence Proofs`_.
   * - M54
     - The program-last pulse of the admission stage is set in reset instead of cleared.
     - Killed by ``sched_launch_skips``
     - The row survived its test at first, because no check looked at the pulse while
       ``rst_n`` is low. The scheduler checker now asserts that no admission pulse is high in
       reset (``a_admit_pulses_reset``), and the assertion is checked in reset as well.
   * - M57
     - A queued descriptor counts as a group only with more than two members, so a group of two
       is not taken as a group.
     - Killed by ``sched_group_stream2``
     - The row survived ``sched_launch_skips``, whose only group has three members. The test
       column names ``sched_group_stream2``, which runs a group of two.

Equivalence Proofs
------------------

A mutant that no test can kill is proved equivalent to the design with the equivalence checker
of Yosys (eqy). ``dv/equiv/run_equiv.py <id>...`` builds two copies of the RTL, the gate copy
with the row's fault applied, fills the sources of both into ``dv/equiv/<id>.eqy``, runs eqy in
the build folder, and exits non-zero unless eqy reports the designs equivalent. A partition that
is not equivalent, undecided or timed out fails the run.

A proof must finish within 240 s of wall-clock time on two cores, because ``make mutants`` runs
beside other targets in CI. The proof of M52 holds the beat senders and the host only, because
over the whole scheduler with the ring host the induction on the CRC registers of the read
manager's session fetch runs for more than 7 minutes.

eqy cuts the design at every net it can match by name and compares the partitions between the
cuts from any state. M17 and M24 differ only in state that a reset or the TAP sequence makes
unreachable. The registers that hold the difference, the registers that decide whether it is
read, and every named net between them are therefore excluded from matching and proved as
state. M52 differs in a register that no logic reads, and M66 in writes to a word that does not
exist, so neither needs such an exclusion. Every register of both copies starts at zero. Because any input sequence may begin with
a reset, equivalence from that common state covers every state reached after a reset. Each
partition is tried by induction of depth 4 first and by PDR when induction cannot close it.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 8 20 30 42

   * - Id
     - Top
     - Proved as state
     - Argument
   * - M17
     - ``jlb_auth_tap``
     - ``dr_q``, ``state_q``, ``ir_q`` and the decoded TAP states, register length and update
       strobes
     - Bits above the selected register shift only among themselves and never reach TDO, the
       update fields or the command queue. Every DR scan passes Capture-DR, which loads the
       whole shift register, before Shift-DR, and the instruction changes only in Update-IR and
       Test-Logic-Reset. PDR is needed because the invariant must hold over any stay in
       Pause-DR. The two TDO flops are moved to the rising edge of ``tck`` in both copies, which
       is sound because they sample registers only and feed nothing but the outputs. 207 of
       the 230 partitions close by induction and 23 by PDR.
   * - M24
     - ``jlb_equiv_cmp_session``
     - ``compare_q``, ``compare_fail_q``, the session ``state_q`` and the STATUS hold
     - The compare pulse reaches only the session control, which shares the cluster reset
       with the compare unit. The extra pulse meets a session in IDLE with the compare result
       cleared, so no count, verdict, STATUS hold or fail flag takes it. The wrapper
       ``dv/equiv/jlb_equiv_cmp_session.sv`` connects the two blocks as the cluster does and
       leaves every other input free. 3,507 of the 3,508 partitions close by induction, and the
       STATUS request closes by PDR.
   * - M52
     - ``jlb_equiv_beat_host``
     - None
     - Inside the scheduler and the top level the last flag of each beat sender is a wire to
       the ring host, and no other logic reads it. The wrapper
       ``dv/equiv/jlb_equiv_beat_host.sv`` connects the five beat senders (four session
       contexts and the group context) to the unmodified ring host on their channels, as
       ``jlb_top`` does, and makes every other sender output a port. Because the host reads
       no flag, the register is removed from both copies when they are read in, and all 790
       partitions close by induction. The host's buffers between the names of one net are
       left out (``insbuf off``), because a partition for every name gives over 6,000
       partitions for the host alone and takes the run past its budget.
   * - M66
     - ``jlb_sched_ctx_fetch``
     - None
     - The mutated loop makes one more pass over the per-word flags of the mask buffer, and that
       pass writes word 16 of the 16-word vectors, which does not exist, so no signal changes.
       All 868 partitions close by induction in the release run of ``make mutants``.

Scheduler Rows
--------------

Three rows in the register block are killed by the register block tests of `Register Block`_. The outcome of every ``sched`` row is listed below.

.. list-table:: Scheduler rows
   :header-rows: 1
   :widths: 8 26 22 44

   * - Id
     - Line
     - Test
     - Outcome
   * - M01
     - ``jlb_sched_fetch.sv`` reset branch
     - ``top_keyoff_one``
     - Killed, the program never ends.
   * - M02
     - ``jlb_sched_fetch.sv`` error pulse
     - ``top_keyoff_one``
     - Killed, AXI_ERRORS counts beats without an error response.
   * - M03
     - ``jlb_regs_faillog.sv`` overflow clear
     - ``regs_fail_overflow``
     - Killed, OVERFLOW clears at the first pop.
   * - M05
     - ``jlb_sched_prog.sv`` aborted flag
     - ``top_abort_start``
     - Killed, PROG_RESULT is not ABORTED.
   * - M08
     - ``jlb_sched_ctx_fetch.sv`` request valid
     - ``top_short_preload``
     - Killed by ``a_fetch_req_reset`` of the scheduler checker, a read request while
       ``rst_n`` is low. With the fault the request is high only in reset and falls in the
       first cycle after the release, so no port changes. Waived in release 1.2.
   * - M12
     - ``jlb_sched_ctx.sv`` poll completion
     - ``top_poll_single``
     - Killed, a second poll is offered while the first is outstanding.
   * - M13
     - ``jlb_sched.sv`` fail entry arbitration
     - ``top_keyoff_one``
     - Killed, the fail log holds entries the model does not have.
   * - M15
     - ``jlb_sched.sv`` beat valid
     - ``top_keyoff_one``
     - Killed, the program never ends.
   * - M19
     - ``jlb_sched_admit.sv`` descriptor check
     - ``top_keyoff_one``
     - Killed, a valid session is refused.
   * - M22
     - ``jlb_regs.sv`` alarm reset
     - ``top_keyoff_one``
     - Killed, ``fc_alarm`` is high.
   * - M23
     - ``jlb_regs.sv`` interrupt clear
     - ``regs_int_clear``
     - Killed, a write of INT_ENABLE clears PROG_END.
   * - M25
     - ``jlb_sched_prog.sv`` software start
     - ``top_sw_start``
     - Killed, no program starts.
   * - M26
     - ``jlb_regs.sv`` CTRL write response
     - ``regs_ctrl_write``
     - Killed, a CTRL write answers PSLVERR.
   * - M28
     - ``jlb_sched_ctx_fetch.sv`` golden table end
     - ``top_short_preload_2``
     - Killed, START is sent before the only golden entry has been pushed.
       ``top_short_preload`` on seed 32 does not reach the state in which the fault
       starts a session before its golden entries arrive, so the same case runs on seed 35 as
       ``top_short_preload_2``, which does.
   * - M29
     - ``jlb_sched_ctx.sv`` fail drain flag, admission branch (line 541)
     - ``top_sw_start``
     - Killed, a fail drain READ to a domain whose sessions pass. The line was drawn on the
       ``rst_n`` branch, which holds the same text, and there the fault is equivalent at the
       ports, because the flag is read only in states entered through admission, whose branch
       clears it. The row stands on the admission branch. The table rules let a row follow only
       its own line, so this row departs from them.
   * - M31
     - ``jlb_sched_ctx.sv`` golden wait count compare (line 384)
     - ``top_link_s2_w1``
     - Killed.

Mutant Results
--------------

In the final run of release 1.4.1, ``make mutants`` over the 67 rows passed in ``bash .ci/run``,
in 234 s after the tests: 62 rows killed, M17, M24, M52 and M66 proved equivalent, and M67
waived with the reason given in ``dv/mutants_waived.txt`` (`Chain Mutants`_). No row failed to
build or reached the wall-clock limit.

The equivalence setups were also shown to fail on observable faults, each on a copy. The runs
are listed below, and none of the copies is committed.

.. list-table:: Equivalence setups on observable faults
   :header-rows: 1
   :widths: 56 44

   * - Fault in the copy
     - Result
   * - TDI inverted where it enters the selected register (setup of M17), and a compare pulse
       held high by a failing compare (setup of M24)
     - Both reported not equivalent, with counterexamples, and the runner failed.
   * - The beat sender's request valid set to 1 in the cycles with no request (setup of M52),
       and the M52 fault with a ring host whose builder takes a request on valid or last
     - Both reported not equivalent, on the request valid and on the last flag of the five
       senders, and the runner failed.

The rows of the second draw and the tests that kill them are listed below. Each named test
passes on the unmodified design.

.. list-table:: Memory BIST draw
   :header-rows: 1
   :widths: 8 44 24 24

   * - Id
     - Fault
     - Test
     - Failure seen
   * - M33
     - The endpoint shows a logic fail head as valid whenever the datapath has started
       (``jlb_ep_regs.sv``)
     - ``cluster_fault_fail``
     - More fail entries than the model
   * - M34
     - A write to ``EP_CFG0`` or ``EP_CFG2`` also loads ``EP_CFG1``, and a write to ``EP_CFG1``
       does not (``jlb_ep_regs.sv``)
     - ``cluster_timing_l1``
     - An error code on a configuration write and a session that never ends
   * - M35
     - The memory fail flags are cleared in every cycle out of reset (``jlb_mbist_log.sv``)
     - ``mbist_stuck_overflow``
     - Fail flags zero
   * - M36
     - The read pointer of the descriptor queue never moves (``jlb_sched_admit.sv``)
     - ``sched_memory_program``
     - Scheduler assertion, wrong events and no program end
   * - M37
     - The failing read count steps down (``jlb_mbist_log.sv``)
     - ``mbist_stuck_overflow``
     - Checker assertion and a wrong count
   * - M38
     - Every powered domain counts as a power return (``jlb_sched.sv``)
     - ``sched_power_return``
     - Scheduler assertion
   * - M39
     - The memory read enable resets to 1 (``jlb_mbist.sv``)
     - ``mbist_reset``
     - Checker assertion on the memory bus outside the test
   * - M40
     - Every applied endpoint write counts as a refused buffer push (``jlb_ep_regs.sv``)
     - ``cluster_reseed``
     - Session error and scan timing errors

The rows of the third draw and the tests that kill them are listed below. Each named test
passes on the unmodified design.

.. list-table:: Group delivery draw
   :header-rows: 1
   :widths: 8 44 24 24

   * - Id
     - Fault
     - Test
     - Failure seen
   * - M41
     - The group context counts CFG and MASK as outside the session, so an abort or error in
       setup is not taken there (``jlb_sched_group.sv``, control)
     - ``sched_group_abort_setup``
     - Cycle watchdog of the testbench
   * - M42
     - The member flag of a session context is cleared in every cycle out of reset, so a member
       fetches and sends its own setup (``jlb_sched_ctx.sv``, control)
     - ``sched_group_stream2``
     - A WRITE on a member's own channel during the group session, and no program end
   * - M43
     - A retiring group window entry clears the live flag of every other slot and keeps its
       own (``jlb_snet_host_window.sv``, control)
     - ``ring_host_group_power_1``
     - The smaller group fails, and the idle flags rise with a request outstanding
   * - M45
     - A request is sent silently only when its destination discards it and it is also a
       rejected group request, so rejected and discarded requests reach the ring
       (``jlb_snet_host_tx.sv``, data)
     - ``ring_host_group_reject_1``
     - Host checker assertion, a rejected group request sent
   * - M46
     - The room flag of every host window resets to 0 (``jlb_snet_host_window.sv``, data)
     - ``ring_host_group_first_take_1``
     - Beat 0 taken in the third cycle after reset, not the second
   * - M47
     - A MEMORY group is refused for a member whose repair is loaded, not for one that is
       unrepaired (``jlb_sched_admit.sv``, data)
     - ``sched_group_memory_unrepaired``
     - Scheduler checker assertion and wrong verdicts
   * - M48
     - The endpoint's write group flag resets to 1 (``jlb_ep_link.sv``, data)
     - ``ring_group_reset_1``
     - Endpoint link checker assertion, group flag without a write word

The rows of the fourth draw and their outcome are listed below. Each named test passes on the
unmodified design.

.. list-table:: Beat sender draw
   :header-rows: 1
   :widths: 8 44 24 24

   * - Id
     - Fault
     - Test
     - Failure seen
   * - M49
     - The group context leaves PRELOAD only while a packet is being sent
       (``jlb_sched_group.sv``, control)
     - ``sched_group_stream2``
     - No program end
   * - M50
     - A session context leaves PRELOAD only while a packet is being sent
       (``jlb_sched_ctx.sv``, control)
     - ``top_keyoff_one``
     - Program still busy at the cycle limit
   * - M51
     - The group context forms a request only while the program's group abort is high
       (``jlb_sched_group.sv``, data)
     - ``sched_group_stream2``
     - No program end
   * - M52
     - The beat sender sets its last flag with no request valid (``jlb_sched_beat_tx.sv``,
       data)
     - Proved equivalent
     - None, see `Survivors`_

The rows of the fifth draw and the tests named for them are listed below. Each named test passes
on the unmodified design in ``make test``. M54 and M57 survived their first runs and were
resolved as `Survivors`_ gives.

.. list-table:: Launch mode draw
   :header-rows: 1
   :widths: 8 62 30

   * - Id
     - Fault
     - Test
   * - M53
     - The endpoint refuses a START for the launch rule only when it is not a LOGIC START
       (``jlb_ep_regs.sv``, control)
     - ``cluster_scan_en_slow``
   * - M54
     - The program-last pulse of the admission stage is set in reset (``jlb_sched_admit.sv``,
       control)
     - ``sched_launch_skips``
   * - M55
     - The launch skip pulse is set in reset (``jlb_sched_admit.sv``, control)
     - ``sched_launch_skips``
   * - M56
     - The launch skip pulse is given for every skip and for every head that breaks the launch
       rule, not for a skip of such a head (``jlb_sched_admit.sv``, control)
     - ``sched_launch_skips``
   * - M57
     - A queued descriptor is a group only with more than two members
       (``jlb_sched_admit.sv``, data)
     - ``sched_group_stream2``
   * - M58
     - The launch rule is checked against the member mask of an ordinary descriptor and
       against the domain field of a group (``jlb_sched_admit.sv``, data)
     - ``sched_launch_skips``
   * - M59
     - Every descriptor whose member mask does not hold exactly one member, an ordinary
       descriptor included, is taken as a group of one member (``jlb_sched_admit.sv``, data)
     - ``sched_launch_skips``
   * - M60
     - The LOC capture phase ends one step early (``jlb_seq.sv``, data)
     - ``cluster_timing_l32``


Known Issues
============

Each line below is a feature not built, a missed target, a failing test that stays in the
suite, or a weakness found by a probe or by reasoning. The README carries the same list.

* ``jlb_sched`` built alone misses the ideal-clock figure of ``make synth`` by 10.2 ps, on a path
  from the group channel completion port, with an input delay of 30% of the period, into the
  write pointer of the group completion FIFO. It is at +104 ps by the layout estimate. In
  ``jlb_top`` the path starts at flops of the ring host, and the block meets 450 MHz in synthesis
  (+73.4 ps) and after routing. The figure of this path moves by tens of picoseconds with small
  changes elsewhere in the scheduler.
* The minimum input delays take the smallest clock latency of the fast corner at both corners (180
  ps on ``clk``, 50 ps on ``tck``), so hold repair at the slow corner, where the leaves of ``clk``
  lie at 388 to 451 ps, still pads input paths. The minimum output delays add the largest hold time
  of the slow corner (74 ps) at both corners, about 40 ps more than the fast corner needs. Together
  they cost 40,303 hold buffers in ``make pnr``.
* The test runner takes the reason it prints for a failed test from the first line with "rror"
  or "TEST FAILED", so a run that fails only on a concurrent assertion, whose simulator message
  starts with "ERROR:", can show a MEASURE line or "TEST PASSED" as its reason. The run is still
  counted as failed from the simulator's exit code.
* ``ring_group_power_inside_1`` and ``_2`` never take node 0 as the node whose power changes inside
  a packet, because its input comes straight from the bench's host process on the edge that also
  times the power change.
* The status poll check of ``top_poll_quiet_sweep`` reads the host's status port inside the design,
  so that test cannot run at gate level.
* ``top_reset_rst`` checks ``dom_rst_req`` low and ``dom_iso_req`` and ``dom_repair_done`` unchanged
  from the first edge after the assertion, and ``top_reset_pwr`` checks ``dom_iso_req`` unchanged
  from the fourth edge after the pin falls. The specification lets ``dom_rst_req`` fall up to the
  fifth edge and ``dom_iso_req`` change up to the third after ``rst_n`` asserts, and ``dom_iso_req``
  change up to the fifth after the pin falls. Both pass, but a legal case such as ``rst_n`` during a
  reset handshake would fail them.
* At the slow corner the leaves of ``clk`` span 62.3 ps after routing, more than the 60 ps leaf
  spread that the minimum output delays assume. The sign-off check measures from the reference
  register, which lies 7 ps after the earliest leaf, so it passes with 4.8 ps to spare, and a
  layout that moved that register could fail it.
* The layout writes the merged GDS, but no DRC or LVS deck beyond the router's own checks is run
  on it.
* The equivalence proof of the routed netlist runs with the control rule off because of the two
  clocks, so glitches on clocks and resets and the clock crossings are not checked by it.
* Only ``top_keyoff_one``, 16 of the 28 group cases, 8 launch-on-shift cases and the chain
  capture cases ``top_chain_last_pattern`` and ``top_chain_every_s2`` run on the synthesized
  netlist, without timing. The netlist wrapper drives the ring link, endpoint receive, controller reset and
  program end probes from the netlist's registers, but a force on a probe does not reach the
  netlist, and the channel, scheduler and endpoint abort probes stay idle. The group cases with
  ring CRC errors, the lost STATUS, BR-1 and BR-2, ``top_group_error_abort``,
  ``top_group_leave_before_start`` and ``top_group_leave_after_start`` therefore cannot run at
  gate level, and no other top-level test has been tried there.
* ``jlb_top`` holds more flops than the roughly 30,000 that the architecture expects (71,673 in
  ``make synth``).
* The TAP controller is reset by ``trst_n`` and the ``tck`` synchronizer output of ``por_n`` through
  one gate, waived from the reset structure rule because IEEE 1149.1 allows no release
  synchronizer in front of it.
* In the two cycles before its own reset asserts, the scheduler still samples the host and the
  register block, which ``rst_n`` clears at once. A read selected from that state is counted and
  drained, and its AXI rules are checked only in simulation.
* The memory and repair outputs keep running until the second clock edge after ``rst_n``
  asserts, so a memory write or a whole repair update, which sets ``dom_repair_done``, can still
  happen in that time.
* At that second edge a register loaded by the edge is cleared a moment later, which can give a
  short pulse on an output. No netlist check looks for it.
* That ``jlb_iso`` cannot raise ``dom_iso_req`` from the endpoint requests it sees at their reset
  values in its last update edge is argued in the specification, not proved or tested.
* The reset structure query finds synchronizer flops by instance path and stage register name,
  and does not judge the polarity of reset nets.
* ``top_rst_handshake`` shows that the read selected at the assertion of ``rst_n`` is issued and
  drained. Simulation cannot show the setup window hazard that the change removes.
* Reads outstanding, or an address presented, when ``por_n`` is asserted are forgotten. ``por_n``
  must be asserted only with no read outstanding and ARVALID low, or with a reset of the memory
  path, or late beats corrupt the first program.
* After a destination reset of the handshake crossing, recovery takes four more mark round
  trips, and the specification gives no latency for the unlock status after ``trst_n``.
* With ``tck`` stopped after ``por_n``, the TAP and the engine's view of it stay in reset until
  ``tck`` runs.
* The IDCODE manufacturer field is zero and must be set by the integrator.
* A request that fails with a link error may still have been applied at its endpoint, when the
  STATUS of its last attempt was lost. The scheduler then ends the session through the abort path.
* One STATUS carries the most severe response code of all writes applied since the previous
  STATUS, so a write's own code is exact only when it was the only write in that interval.
* The scheduler has no reseed stall counter register. Stalls are measured by the testbench from
  the clock enables.
* Sessions with two patterns shorter than the credit loop (for example L = 8, D = 1) stall at the
  third pattern (``top_short_preload``). No target is set for such sessions.
* Group delivery is proved with a stand-in for the host's group sender, not the host, by
  bounded runs for one-word GWRITEs to two members (depth 34 with corruption, 46 on a clean
  ring), and a resend by timeout lies beyond the depth with corruption.
* Ring delivery is proved only by bounded runs for one-word WRITEs (depth 37 with corruption, 60
  on a clean ring), and completion within a bound after corruption stops is not proved. The
  checkers hold no concurrent form of the proofs' link between a request and its write, nor of
  the completion bound.
* The proof that the endpoint buffers are never pushed while full has no concurrent form in the
  buffer checker, which checks only that such a push changes nothing.
* The budget rule is proved in its form at admission, and its standing form was not decided.
* The compactor proof uses an all-zero good response, so linearity in the sample rests on the
  compactor's structure and on the simulation checker.
* The request length proofs leave out a request cut by the controller reset in the unlock unit.
  The window proof assumes that the builder allocates only into a window with room, and the
  payload count on the ring is checked against the header in simulation only.
* The crossing's progress proof (``cdc_hs_progress``) is bounded to depth 68 at a clock ratio of
  at most one edge, so it covers only the opening after the start-up reset. A wedge after later
  resets is checked in simulation only.
* ``a_take_once`` of the crossing checker reads a counter across the clock domains, so it holds
  in simulation only.
* The address order proof of the March engine is bounded at depth 40 and small: one memory, one
  background, up to 4 words and up to 3 elements of up to 2 operations.
* The repair update proof uses an 8-bit chain only.
* The saturation proof covers the fail log unit alone, with an 8-bit count in place of the
  product's 24 bits.
* The failing read count is not visible in the registers at the top level (only over the ring),
  so its saturation is shown by the unit test and the proof alone.
* March SS does not run on the 65,536-word memory, which runs March C- only.
* The collar SRAM model keeps its content through a power-down.
* The CRC error on the image WRITE is placed by the host's timing, and the test fails loudly if
  the error hits another request. The power drops across the repair update are placed by the
  image's shift count.
* In cases with more than one session per domain, fail log entries are assigned to sessions by
  when each report arrives.
* The collar models take the session kind, which decides whether the memory bus and chain may
  move, from the START seen on the host link.
* ``tb_sched`` runs the scheduler against an idealized ring and endpoint. The scheduler checker
  derives the repair pending and raise conditions itself for its MEMORY admission bound.
* ``top_budget_race`` times its write from internal scheduler signals, so it fails loudly if the
  admission timing changes.
* ``ring_queue_full_1`` and ``_2`` count the runs of each READ at the register port, not
  which of its copies ran. The runs must be at least the copies that found room and at most the
  copies less those that found the queue full. A copy that arrives while a slot is leaving or
  within 8 cycles of another copy counts toward neither bound. These were 157 of 486 and 153 of
  665 copies in the two tests.
* ``top_unlock_pulse`` places its pulses by the specification's timing, with about ten cycles of
  margin, and cannot see a counted success because ``rst_n`` relocks access.
* The port list of the device harness is kept in step with ``jlb_top`` by hand. A missing port
  fails the build, and ``tb_gl_reset`` leaves an input without a listed idle value at X.
* The twin device of the secrecy bench shares every input of the first device, the memory and
  repair inputs included, and the models answer the first device only.
* The digest of the shared test inputs covers only ``dv/model``, ``dv/plant`` and the ``gen*``
  files of each area.
* The Murphi models are small: the destination models leave out more than one destination and a
  corrupted destination field, which the ring testbench covers, and the group model has two
  members, a group window of 2, at most 2 group requests, one packet per link and one move of
  the shared space. The group pipeline model has the same members and group window beside one
  destination window of 1, replay buffers of 2 words, at most two faults and one power loss per
  run, and no other group moving the shared space. The counterexamples of G-1 and G-2 were found
  in the group space only, and the destination halves of their fixes rest on the same argument.
  With one fault beside a WRITE, the group pipeline model checks progress only with group
  requests that name both members (``snet_host_group_fault_both``). With free masks the run took
  302 s with the progress check, past the five-minute limit, so that variant checks safety only.
* Every write failed with ``link_error`` completes alike on the group channel, so
  ``ring_host_group_unsent_1`` sees the order of an unsent write only against the READs placed
  around it. In its attempt limit run only the first READ is taken while the window is still
  failing, and the unsent writes are taken after it.
* G-2 is shown on the ring of RTL nodes and endpoint links by ``ring_g2_*``, whose link stage
  holds the old STATUS or GSYNC for up to 361 cycles of a 400-cycle response timeout, and against
  behavioral nodes by ``ring_host_group_g2_1``. The ring of ``jlb_top`` has no such stage, so the top
  level shows only the power loss that starts the case (``top_group_error_power_loss``).
* Simulation shows no metastability, so the extra synchronizer flops of the clock crossing
  handshake and the freeze of the surviving isolation and lockout state are argued, not shown by
  a failing test.
* Mutants M17, M24, M52 and M66 are proved equivalent by the equivalence checker, not killed by a
  test. M67 is waived, because no test can tell it from the design and a proof would need the
  whole session context around the drain.
* The plant's fault sample leaves out faults that change a shift cycle, because the kyupy model
  covers the capture cycles only.
* The lowest member's domain is not admitted again until the group context is idle, because its
  queues serve the group, even when that member has left the group early.
* The members' first shift cycles can lie further apart than the three cycles of the plan
  when a node between them inserts a response as GO passes, because GO then waits in that
  node's insertion FIFO. The specification's bound adds these waits, and
  ``top_group_error_status_lost`` shows 8 cycles, of which GO waited 5 at nodes 1 and 2.
* The start skew bound is checked in every top-level group test, for a GO sent once. A GO sent
  again is only reported, and MEMORY group sessions have no shift cycle to check.
* Short LOS patterns with windows of one pattern (``L`` of 1 or 2 at ``D`` of 1 and ``S`` of 0)
  wait at some window boundaries by the snapshot rule even with every golden entry present, as
  the specification gives.
* The shift exposure filter of the transition fault sample is a simulation on 512 random plant
  states, so a net that disturbs a shift only in rarer states can remain in the sample.
* The netlist of the gate-level runs is synthesized with the default ``ScanEnOneCycle``, so the
  testbenches built with another value (``top_los_skips``, ``cluster_scan_en_slow``) cannot run
  at gate level.
* The LOS sequence proof is bounded at depth 30 and small: ``L`` up to 3, ``D`` up to 2 and up
  to three patterns.
* ``top_los_stall_s0`` measures a host link load of 84.8%, 0.2 points under the 85% limit that
  it checks, so another simulator seed or memory latency can make it fail.
* ``top_chain_log_full`` reads the scheduler's internal fail log push to find the arrival cycle
  at the register block, so it cannot run at gate level.
* A session error that arrives in the cycle of a flagged push can still let that push through,
  because the error reaches the drain one cycle later through the abort state (a program abort
  stops it in the same cycle).
* The chain pairing proof is bounded at depth 32 and small, with two chains carrying data and the
  endpoint's behaviour assumed. It took 153 s of the 900 s limit of each proof in the final CI
  run, and 678 to 796 s in earlier runs in which the simulation targets, or a layout or gate-level
  run beside them, shared its cores at the same priority.
* That ``jlb_cmp`` with chain capture off equals its release 1.3 form is not proved unbounded,
  because that proof was undecided after 20 minutes. A bounded check to depth 20 passed, and
  ``jlb_seq`` was proved equal unbounded.
* No test sees a chain table request withdrawn in favour of a seed or golden request.
* The drain's active condition on the chain register data (``rdata_take`` in
  ``jlb_sched_drain``) is redundant, because data that arrives late cannot reach a push.
