====================================
Japonica-LBIST Design Review Results
====================================

.. sectnum::

Findings
========

The plan was reviewed against the requirements before design work started. Each finding below
is a case that broke the plan, with the fix that was taken into the architecture and the test or
run that covers it.

.. list-table:: Design review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1 stale verdict
     - A second session on a domain whose last session passed is reported PASS from a status
       word sent before its START, or from a refused START.
     - high
     - START carries a session tag, clears the verdict and counts, and every status word echoes
       the tag. The scheduler ignores untagged words and reports ABORT or ERROR itself.
     - ``top_back_to_back``, ``top_abort_start``, ``top_abort_start_late``, ``top_pwr_glitch``; the budget checker in ``jlb_sched_chk`` holds in every top-level test (``top_budget_four`` loads it)
   * - DR-2 READ retired by STATUS
     - The RDATA of a fail FIFO READ is lost or delayed behind a STATUS whose acknowledgement
       retires the READ, so a diagnosis entry is never delivered.
     - high
     - A READ is retired only by its own RDATA. RDATA and NACK leave ahead of a waiting STATUS.
       A duplicate READ is executed again.
     - ``ring_dr2_1`` to ``ring_dr2_3``, ``ring_model_m1_1``, ``ring_model_m2_1``
   * - DR-3 session end never seen
     - The final STATUS is lost, or ``rst_ack`` never rises, and the program waits forever.
     - high
     - The endpoint reaches ENDED whether or not the domain is back in function. The scheduler
       polls with READ after the status timeout in every waiting state.
     - ``top_status_flip`` (final STATUS corrupted on the ring), ``top_rst_stuck``
   * - DR-4 error leaves session running
     - A seed WRITE runs out of attempts, or a seed table read returns SLVERR, and the endpoint
       waits for the seed with the domain isolated and its weight held.
     - high
     - Link, AXI and power-loss errors in an active session take the abort path and release the
       weight once the endpoint is idle.
     - ``top_seed_link_error`` (attempt limit 1), ``top_slverr_seed``
   * - DR-5 return-link load
     - Windows of one pattern produce three STATUS per pattern per domain, which delays credits
       beyond the reseed slack.
     - medium
     - A boundary STATUS is held until the boundary's window compare has finished, so two STATUS
       per pattern remain. A seed push waits up to 20 cycles to leave with its golden entry in
       one 5-word WRITE, and a START waits while another domain is in its configuration or mask
       step.
     - ``top_link_s0_w1``, ``top_link_s0_w16``, ``top_link_s2_w1``, ``top_link_s2_w16`` in
       ``make test``, all four within the load budget with no reseed stall
   * - DR-6 power-down drops isolation
     - A domain under test loses power and its isolation falls with the cluster reset, so it
       returns to function with scan state.
     - medium
     - The isolation state survives the power-down hold, and reset runs before release when
       power returns.
     - ``top_pwr_glitch``, ``iso_pwr_glitch``
   * - DR-7 tables shorter than two entries
     - With P = 5, W = 8 and R = 255 the scheduler pushes two seeds and two goldens and reads
       past both tables.
     - medium
     - At most ``ceil(P/R)`` seeds and ``ceil(P/W)`` goldens are fetched and pushed. Both
       endpoint buffers are emptied at session end, on abort and by an idle configuration write.
     - ``top_short_tables``, with the memory model flagging any read outside a table
   * - DR-8 gap in the fail log
     - A fault that fails every one-pattern window fills the fail FIFO, a window is dropped, and
       later windows are logged after the drain.
     - medium
     - After the first dropped failing window, the rest of the session is only counted.
     - ``cluster_fault_overflow``, ``cluster_fault_drain``
   * - DR-9 AXI outstanding bursts
     - Memory latency of 100 cycles with one-pattern windows needs about 11 bursts in flight
       against a limit of 8.
     - medium
     - Up to 16 bursts outstanding and 8-entry queues refilled 4 entries at a time.
     - ``top_reseed_stall`` (memory latency 100, zero stalls)

Second Review
=============

A second reading of the plan produced the cases below. Each was checked against the design as it
stood, and the table gives the outcome.

.. list-table:: Second review cases
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR-1 reset of a domain that never isolated
     - ``iso_ack`` comes late, past the isolation timeout. Running reset and release anyway
       resets a domain that is still connected, and the late acknowledge is later taken for a
       new isolation.
     - high
     - After an isolation timeout the error is reported and ``iso_req`` stays high. Reset starts
       only once ``iso_ack`` is high, also in the recovery after ``rst_n``.
     - ``iso_late_iso_ack``. The fix was built in from the start.
   * - SR-2 program death without alarm
     - A descriptor read error ends the program with no session event and no alarm.
     - medium
     - The program alarm is also raised when a program ends before its last descriptor has been
       read and completed.
     - ``top_slverr_desc``
   * - SR-3 tester session blocks the self-test
     - A session started through external ring access waits for seeds forever once a program
       starts, and the program waits for that domain.
     - high
     - At program start the scheduler raises the abort line to every busy endpoint that it did
       not start and waits until it is idle.
     - ``top_tester_session`` (busy at program start), ``top_relock_trst`` and
       ``top_relock_wrong`` (relock while no program runs).
   * - SR-4 stale AXI read data
     - Read beats in flight at ``rst_n`` or at an early session end are taken by the next
       descriptor or session.
     - high
     - Outstanding beats are counted and discarded before their queues are reused. The read
       port and the beat count are reset by ``por_n`` only and see ``rst_n`` through a
       synchronizer, so an address presented at ``rst_n`` completes its handshake and its burst
       is counted and drained.
     - ``top_rst_stale``, ``top_reset_drain`` and ``top_reset_rst`` for ``rst_n``, with the
       read port rule checked by the memory model in every top-level test,
       ``top_early_slverr`` and ``top_early_link`` for an early session end.
   * - SR-5 reset assertion inside an update
     - ``rst_n`` or a power-down asserting close to a clock edge clears the drivers of flops that
       survive it, which can capture a half-updated value.
     - medium
     - The surviving flops are frozen by a registered enable before the internal reset of their
       drivers asserts. ``por_n`` stays asynchronous.
     - ``iso_rst_n_pulse``, ``iso_pwr_glitch``, ``auth_rst_fail_update``, and the freeze assertion of ``jlb_iso_chk``. Simulation shows no metastable capture, so the case itself is argued, not shown.
   * - SR-6 mask seed applied one pattern early
     - Loading the mask seed with its PRPG seed makes it mask the previous pattern's response,
       and the final unload has no seed of its own.
     - medium
     - The mask seed of an entry is held for one pattern and loaded before the unload of its own
       pattern, including the final unload phase.
     - ``top_xmask_seed``, ``top_xmask_cleared``

Memory BIST and Repair Loading
==============================

The plan for memory BIST with repair-fuse loading was reviewed against the requirements by a
reviewer who had no part in it. Concrete cases of normal operation, limits, errors, resets and
budgets were worked through the plan, and each fix below was taken into the plan before the RTL
was written. The chapter Memory BIST and Repair of the interface specification gives the rules
as built.

.. list-table:: Memory BIST and repair review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - MR-1 unrepaired domain
     - Domain 1 is powered down and up while a key-off program runs. Its repair registers are
       empty, a software repair is refused while the program is busy, and the program's next
       MEMORY descriptor for domain 1 fails a good, repairable part. At boot every domain runs
       unrepaired until a program reaches it.
     - high
     - Each domain has a repair done output (``dom_repair_done``) for the chip's reset
       controller. A repair request is raised in hardware when the controller leaves reset and
       when a domain's power returns, and a pending request is admitted ahead of the program's
       head. The reset values of the repair table base and of the automatic repair enables are
       the ``jlb_top`` parameters ``RepairBaseReset`` and ``RepairAutoReset``. A MEMORY
       descriptor waits while its domain has a repair pending, and is skipped with ERROR when
       automatic repair is on and the repair is not loaded.
     - ``top_mem_mr1_boot`` (four domains repaired after ``por_n`` with no software),
       ``top_mem_mr1_power`` (power cycle of domain 1 in a key-off program, repair ahead of the
       head, the MEMORY descriptor waits and passes), ``top_mem_mr1_rst`` (``rst_n`` in a boot
       repair, request raised again), ``sched_repair_boot``, ``sched_memory_after_repair``,
       ``sched_power_return``, ``sched_program_beside_repair``, and ``sched_admit`` with MEMORY
       heads and free repair inputs
   * - MR-2 unchecked image
     - A boot repair reads the fuse shadow before the fuse controller has filled it. The
       all-zero image reads back equal, the repair passes, repair done rises and the domain runs
       on bad rows.
     - high
     - A fuse shadow valid input (``fuse_shadow_valid``) is added, and repair requests wait for
       it. Each repair table entry carries a CRC-32 over its length and image, which the session
       context checks before anything is sent. A mismatch ends the session with ERROR and raises
       the alarm.
     - ``top_mem_mr2_fuse_wait`` (no fuse shadow read and no isolation before valid),
       ``top_mem_mr2_crc`` (corrupted entry, ERROR and alarm, no WRITE on the ring, repair done
       stays low), ``sched_entry_errors``, and the model checks ``crc_against_zlib`` and
       ``repair_table_entry``
   * - MR-3 repair flag across resets
     - ``rst_n`` clears a repair-loaded bit in the registers although the collars keep their
       repair. A power cycle during ``rst_n`` is missed by an edge detector, and set and clear
       can meet in one cycle.
     - medium
     - The repair-loaded flag is kept in ``jlb_iso`` with the isolation state and reset by
       ``por_n`` only. It is set by the update strobe and cleared in every cycle in which the
       synchronized ``dom_pwr_on`` is low, and clear wins.
     - ``top_mem_mr3_rst_keep`` (repair done kept through ``rst_n``), ``top_mem_mr3_pwr_rst``
       (power drop during ``rst_n``), ``top_mem_mr3_pwr_update`` (power drops swept across the
       update cycle), ``iso_repair_flag``, ``cluster_mem_reset``, and ``a_repair_done_set`` and
       ``a_repair_done_clear`` in the isolation proofs
   * - MR-4 fail count wrap
     - A stuck read data bit on 8 memories of 65,536 words gives over 2^26 failing reads. A
       24-bit count wraps, and a verdict taken from it could be PASS.
     - low
     - The failing read count saturates, and the verdict comes from the sticky per-memory fail
       flags only.
     - ``mbist_count_saturate`` (unit test and proof), ``mbist_stuck_overflow``,
       ``top_mem_mr4_stuck_bit`` (FAIL, every enabled memory flagged), and the model check
       ``count_saturates``
   * - MR-5 stale memory fail flags
     - A memory session ends FAIL and the domain powers down before the scheduler's READ of the
       flags returns. The registers show the previous session's flags beside the new verdict.
     - low
     - The flags travel in the ENDED status word of the session, and the register is cleared
       when the domain's next memory session is admitted.
     - ``top_mem_mr5_pwr_ended`` (flags equal to the model's for that session),
       ``sched_flags_power_early``, ``sched_flags_power_before``, ``sched_flags_power_same``,
       ``sched_flags_power_after``

Reset Changes of Release 1.0
============================

The three reset changes of release 1.0 were reviewed against the reset sections of the interface
specification, without the RTL. They are the scheduler's read port and beat count kept on
``por_n``, the settle beats of the handshake crossing after a source reset, and the TAP reset by
``por_n``. The findings are listed below.

.. list-table:: Reset change review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RR-1 crossing destination reset
     - A RESPONSE crosses from ``tck`` to ``clk`` and ``rst_n`` pulses for about 11 ns after the
       engine took it. A destination that opens at once on the reset values of its
       synchronizers sees the live request as a new toggle, presents the RESPONSE again, counts
       it as a failure and leaves the source waiting for a close.
     - high
     - After its own reset the destination exchanges four settle marks with the source, as the
       source does with its beats, and leaves its wait only when it sees the source closed. The
       release RTL already waited for the source to close, and neither its crossing proof nor
       ``top_unlock_pulse`` run on it showed the case. The marks remove the dependence on the
       reset values of the destination's synchronizers.
     - ``cdc_hs`` and ``cdc_hs_loss`` (resets of either side at any phase, no word captured or
       taken twice, none lost without ``src_drop_p``), ``cdc_hs_progress`` (no wedge after the
       start-up reset, bounded to depth 68), ``common_cdc_*`` with short resets of each side
       swept over a transfer, the assertions of ``jlb_cdc_hs_chk`` (``a_take_once``,
       ``a_no_wedge``), ``auth_rst_engine`` and ``top_unlock_pulse``
   * - RR-2 asynchronous reset into the read port
     - ``rst_n`` falls just before the edge at which an address is accepted while another read
       is being selected. The requesters and the tag FIFO clear asynchronously, so the inputs of
       the ``por_n``-only address flops change in their setup window and resolve independently.
       The result can be a 16-beat burst at a stale address across 4 KB, or a handshake that
       the count misses, which leaves fetch dead until ``por_n``. The isolation controller
       ``jlb_iso`` has the same case. Its ``por_n``-only registers (``dom_iso_req``, the
       handshake state and the repair-loaded flag) read the endpoint's isolation and restore
       requests, its handshake timeout and ``dom_rep_update``, which the cluster reset cleared
       at once.
     - medium
     - Every scheduler register takes the controller reset through the scheduler's own two-flop
       synchronizer, cleared by ``por_n``, so ``rst_n`` asserts on clock edges in the logic that
       feeds the read port. A read selected before the scheduler reset takes effect is issued,
       counted and drained like any other. Only the report registers that drive the fault
       collector port take the controller reset at once. The cluster reset of each domain
       samples ``rst_n`` and the synchronized power flag in a two-flop synchronizer cleared by
       ``por_n`` alone, so the endpoint, datapath, memory BIST engine and repair chain enter
       reset at the second edge, one edge before ``jlb_iso`` freezes ``dom_iso_req``.
     - ``top_rst_handshake`` (``rst_n`` asserted in the cycle of an address handshake with the
       next read selected, that read presented at edge 1 or 2, the next program passes). The
       reset structure query of ``make resets`` lists the inputs of every register reset by
       ``por_n`` alone, and none of them comes from a register that ``rst_n`` clears
       asynchronously. ``cluster_mem_reset`` (memory and repair outputs held at the first edge
       after ``rst_n`` and at their reset values from the second, repair flag kept),
       ``iso_rst_n_pulse``, ``iso_pwr_glitch``, ``top_reset_rst``, ``top_rst_mid``,
       ``top_pwr_glitch`` and ``top_reset_pwr``. Simulation cannot show the setup window
       hazard itself.
   * - RR-3 ``por_n`` with an address presented
     - The beat count is zero and ARVALID is high when ``por_n`` falls. The memory can take the
       address in a handshake that the cleared count never sees, and 16 late beats corrupt the
       first read.
     - low
     - The specification asks for ``por_n`` only with no read outstanding and ARVALID low, or
       for the memory path to be reset with ``por_n``.
     - Specification only
   * - RR-4 TAP release from ``por_n``
     - ``por_n`` is released into the TAP 30 ps before a ``tck`` edge with TMS low. Two state
       bits leave reset on different edges, and the TAP lands in Capture-IR or Update-IR, out
       of step with the tester.
     - low
     - ``por_n`` reaches the TAP through a ``tck`` reset synchronizer, and the specification
       asks the tester for five TCK with TMS high before its first access after ``por_n``.
     - ``auth_por_phases`` (16 release phases across one TCK period)

Broadcast to Identical Domains
==============================

The plan for group sessions was reviewed against the requirements, the plan and the ring and
session context chapters of the interface specification by one reviewer. Ordinary group
sessions, errors, resets, aborts, mask changes and the budgets were worked through it, and each
fix below was taken into the plan before the RTL of the host, node, endpoint link and scheduler
was changed. The findings are listed below.

.. list-table:: Broadcast review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BR-1 stale group acknowledgement
     - Group {2,3} ends with both endpoints expecting group seq 10, and their later STATUS keep
       reporting it. Group {0,1} moves the shared space to 6. When {2,3} runs again, GSYNC(6)
       opens 6 to 9, and the held acknowledgement of 10 retires GSYNC(6) and GWRITEs 7 to 9
       unchecked. If GSYNC(6) is corrupted at node 2, endpoint 2 takes 7 to 9 as duplicates and
       runs the new seeds on the old configuration and mask.
     - high
     - After GSYNC(``g``) the host counts a member's group acknowledgement only once that member
       reports exactly ``g+1``. Until then a NACK from that member resends from the GSYNC.
     - ``top_group_br1_stale_ack`` runs {2,3}, then {0,1} until the acknowledgement held by 2
       and 3 lies 2 to 4 ahead of the next GSYNC, then {2,3} with a new setup and its GSYNC
       corrupted at member 3. Every member's verdict equals the model's, the NACK carries the
       held acknowledgement and the GSYNC is resent. ``ring_host_group_br1_*`` move the group
       space by 12, 14, 15, 16 or 17 and corrupt the GSYNC into one or both members. The
       Murphi model ``snet_group_two`` runs two groups over the shared space with a corrupted
       GSYNC (``make model``).
   * - BR-2 abort lines fall with group writes outstanding
     - ``abort_req`` rises while the group START or its resend is still in the group window. The
       host's idle for each domain counts only unicast entries and the endpoints are idle, so
       every abort line falls at once and ABORT is reported. START then arrives, and the
       endpoint isolates its domain with empty buffers and waits for seed 0 for ever.
     - high
     - The host's idle indication for domain ``d`` also counts the group entries whose mask
       holds ``d``.
     - ``top_group_br2_abort_start`` (``abort_req`` in the cycle after the group START is sent)
       and ``top_group_br2_abort_resend`` (``abort_req`` at the resend of a START that member 2
       answered with NACK). Every member reports ABORT and returns to function, no START
       reaches a member and no member is isolated after its abort line has fallen, and the next
       group program passes.
   * - BR-3 member that ends on its own hangs the group
     - Group {0,1}, P = 100, R = 1. The isolation of domain 1 times out and its endpoint ends
       ERROR with no seed used. Credits follow the slowest member and stay at zero, so domain 0
       waits at pattern 2, isolated with clocks off, for ever. Counting the emptied buffer as
       free instead overflows endpoint 1, and its code ends healthy domain 0 with ERROR.
     - high
     - A member whose endpoint reaches ENDED, or whose own context ends it, leaves the group.
       It drops out of the credit minimum and out of the masks of later group requests. An
       endpoint with no session acknowledges group seed and golden pushes with ``RESP_OK`` and
       discards them.
     - ``top_group_br3_iso_timeout``: the isolation of member 1 of a group of three times out.
       Members 0 and 2 pass with the model's verdicts, as does the same descriptor run alone on
       each afterwards, and member 1 reports ERROR. In the scheduler alone,
       ``sched_group_leave3`` and ``sched_group_leave2`` end a member after three patterns.
   * - BR-4 group admission blocks the program
     - Budget 100, group {0,1,2}, weight 40. The descriptor is not skipped, because 40 fits
       alone, but 120 never fits, so the head waits for ever and the program never ends. A
       member powered down at key-off blocks the program the same way.
     - high
     - A group descriptor is skipped with ERROR when its weight times the number of members
       exceeds the budget, and skipped as NOT_RUN when a member is powered down as it reaches
       the head.
     - ``top_group_br4_over_budget`` and ``top_group_br4_powered_down``: the skip reports its
       verdict once per member, in member order, and the ordinary descriptor that follows runs
       and passes. In the scheduler alone, ``sched_group_skips`` runs both skips, and the
       admission proof ``sched_admit`` counts a group's weight once per member.
   * - BR-5 group budgets
     - Group packets passed all the way round load the node 3 to host link with 24 STATUS words
       plus 9 group words per 38 cycles, 87% against the 75% bound (97% at settle 0). Refills
       that follow the slowest member stall a member that finished its isolation 40 cycles
       earlier, and seed 2 is 17 cycles late.
     - medium
     - The highest member removes the group packet, and the host consumes it when that node is
       bypassed. Each member waits after isolation for a GO group write, sent when every member
       is isolated or has left, so the members start within a few cycles of each other.
     - ``top_group_load_s0`` and ``top_group_load_s2``: a group of four at L = 32, D = 1,
       R = 1, settle 0 and 2, windows of 1, with isolation acknowledgements delayed differently
       per member. Zero reseed stalls, a host-to-node 0 load of at most a third of the same
       four sessions run one per domain, and a node 3 to host load under its bound.

RTL of Group Sessions
=====================

The RTL changes of group sessions and of the memory BIST follow-up were read against the
interface specification by a reviewer who had not written them. The node, the ring host and
its group window, the endpoint link, registers and session unit, the scheduler with its group
context and member-mode contexts, the register block, and the live register reads of the March
engine and the repair controller were read. The checkers, the testbenches and the parts of the
host transmit path and the endpoint link outside the change were not. GR-4 came from a later
reading of the leave rule, the shared request beat module and the shared beat sender of the
scheduler against the specification's group sections. The findings are listed below.

.. list-table:: Group RTL review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - GR-1 request names a member that left
     - Group {1,2}. Member 2's status poll ends with ``link_error`` one cycle before the group
       START is formed. The group context drops a member from its mask one edge after the
       member's context leaves, so the START still names member 2. If its abort line has
       already fallen, endpoint 2 applies the START and waits for a GO that never names it, and
       the next descriptor on domain 2 waits for ever. Otherwise the START is refused and the
       group ends every healthy member with ERROR.
     - high
     - A member leaves in the cycle its tagged ENDED or an error completion of its own channel
       arrives, and no group request is formed in that cycle, so the next one goes to the mask
       without it.
     - ``sched_group_leave_at_start`` (failed before the fix), ``sched_group_leave_with_start``
       and ``top_group_leave_before_start``: the healthy member passes with the model's verdict
       and the program ends.
   * - GR-2 refill names a member that ended
     - A refill formed in the cycle the member's ENDED arrives, or the next, still names it. The
       endpoint discards it, so the cost is ring load only.
     - low
     - As GR-1.
     - ``sched_group_ended_refill``: every request after the ENDED goes to the other member
       only.
   * - GR-3 scheduler testbench models looser than the specification
     - The endpoint model of ``tb_sched_group`` takes START while the abort line is high, and its
       host idle ignores a group command that is offered and not yet taken.
     - low
     - The models follow the specification.
     - The scheduler group list.
   * - GR-4 START refused by a member that left after it was formed
     - Group {1,2}. Member 2's status poll ends with ``link_error`` in the cycle after the group
       START is formed, so the START names it. Its abort line rises before the START arrives
       and stays up until the START entry completes, so endpoint 2 refuses the START with
       ``RESP_REFUSED``. That code in the group completion is a group error, and the healthy
       member 1 ends with ERROR.
     - medium
     - Fixed. A START from a GWRITE that meets the registered abort line is answered
       ``RESP_OK`` and discarded, as pushes under the line already were, so the group completion
       carries no error and GO goes to the remaining members. The specification also fixes that
       a program abort and an own-channel error in the same cycle give ERROR.
     - ``sched_group_leave_after_start``: member 2 ends with ERROR, its START is dropped, GO
       goes to member 1 alone and member 1 passes. ``top_group_leave_after_start``: the same
       leave at the top level, member 1 ERROR, member 0 as the model, one GO to mask 0001.
       ``cluster_group_abort_start``: a START under the abort line is refused from a WRITE
       and answered ``RESP_OK`` without isolation from a GWRITE. ``sched_group_abort_leave_at_go``:
       the member with the error reports ERROR.

Launch-on-Shift Transition Test
===============================

The plan for launch-on-shift transition test was reviewed against the requirements, the plan, the
interface specification and the plant description by one reviewer. LOS sessions at several
dividers and settles were worked through it step by step, with reseeds, window ends, aborts, mode
changes and group sessions, and each fix below was taken into the plan. The interface
specification states the resulting rules in its sections Scan Enable Timing, Launch on Shift and
Admission and in its chapter Transition Faults. The findings are listed below.

.. list-table:: Launch-on-shift review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LR-1 launch state not defined
     - A LOS diagnosis session at L = 8, D = 1, S = 0 and W = 1, with a slow-to-rise fault on a
       plant net. The plant is clocked in function through the isolation handshake (6 or 7
       edges, by synchronizer phase) and, in a group, while the member waits for GO. The
       scan-out bits of V1 for pattern 0 then differ from the state the model assumes, so window
       0 is logged in one run and not in another. For later patterns, a model that builds V1
       from fault-free responses puts the good bit where the testbench plant holds the faulty
       one.
     - medium
     - The plant state before the session is its state in the first cycle with ``dom_clk_en``
       low, and the testbench sets the plant to the state of the case in that cycle. The model
       simulates the patterns of each fault in order on the faulty machine, with the inputs of
       each cycle, and the whole fan-out of scan enable and the nets that reach a shift through a
       merged scan multiplexer are left out of the fault sample.
     - ``top_los_diag``: a LOS diagnosis campaign with transition faults whose launch depends on
       the scan-out bit of V1, run with isolation acknowledgements of different delays.
       ``top_los_diag_group``: the same campaign in a group session. In both the fail logs equal
       the model's.
   * - LR-2 one-cycle scan enable guarded in the wrong place
     - LOC with a settle of 0 also changes scan enable between two pulses one cycle apart, so a
       guard on LOS alone still admits it on a domain with a slow scan enable tree, and a good
       domain reports FAIL. An unlocked tester can also write the LOS bit and START over JTAG,
       which a guard in the scheduler never sees.
     - low
     - The ``jlb_top`` parameter ``ScanEnOneCycle`` states per domain whether scan enable settles
       in one ``clk`` period. The scheduler skips with ERROR a LOS or settle 0 descriptor for a
       domain without it and counts the skip in ``LAUNCH_SKIPS``, and the endpoint refuses such
       a START with ``RESP_SCAN_EN`` by whatever route it comes.
     - ``sched_launch_skips`` and ``sched_launch_mode`` of ``tb_sched``. ``top_los_skips``: LOS and settle 0
       descriptors on a domain without the property, each skipped with ERROR and followed by a
       descriptor that runs, then the same configuration and START over JTAG refused with
       ``RESP_SCAN_EN``. ``cluster_scan_en_slow`` and ``cluster_scan_en_slow_group``: the
       refusal at the endpoint of one domain cluster, from WRITE and GWRITE.

The budgets of the plan were recomputed and hold. At L = 32 and D = 1 a LOS pattern takes 33
cycles with a settle of 0 and 35 with a settle of 2, against 34 and 38 in LOC. With four domains
reseeding every pattern and windows of one pattern, the host to node 0 link carries 28 words per
pattern (84.8% and 80.0%) and the node 3 to host link at most 24 (72.7% and 68.6%). The reseed
loop keeps two patterns of slack less one cycle, 65 cycles at a settle of 0, because the seed is
taken in the launch cycle. The loop takes about 53 cycles and the hold of the boundary STATUS
until its compare about 5 more, so about 7 cycles remain.

Review of the Failing-Chain Capture Plan
========================================

The plan for failing-chain capture was reviewed against the requirements, the plan and the
interface specification's rules for the fail drain, the register fail log, the compare unit's
fail FIFO, the sequencer's waits, group sessions and aborts. Diagnosis sessions with chain capture
on one and on four domains were worked through it step by step, with full buffers and logs,
errors, aborts, resets, group sessions and sessions started over JTAG. The added flop count
(about 10,300), the ring words of a drain (8 request and 24 response words per failing window)
and the round trip of a drain (about 150 cycles, set by the chain READs, with the table read
hidden under them) were recomputed and hold. Each fix below was taken into the plan, and the
interface specification states the resulting rules in its chapter Failing-Chain Capture.

.. list-table:: Failing-chain capture review findings
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - Name
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CR-1 snapshot overwritten while the compare waits
     - L = 32, D = 1, S = 2, W = 1, with a fault that fails every window. Windows 0 and 1 fill
       the chain buffer, and the compare of window 2 waits for room. The held-snapshot rule sees
       the golden entry of window 2 present and starts the phase that ends window 3, whose
       snapshot overwrites that of window 2. Window 2 is lost, and every later window is
       compared with the golden entry of the window before it.
     - high
     - In a chain capture session a window-ending phase that starts while an older window waits
       for its compare also needs a free chain buffer entry, and the sequencer sees the chain
       buffer's fill. The wait comes after the trailing settle with the clock enable low.
     - ``top_chain_every_s0`` and ``top_chain_every_s2``: a diagnosis session with chain capture
       on and a fault that fails every window, at L = 32, D = 1 and a settle of 0 and of 2, with
       every window's fail entry and vector compared with the model's. ``cluster_chain_full``:
       the wait with a full chain buffer in one domain cluster. The bounded proof
       ``chain_pairing`` across the sequencer and the compare unit: the fail FIFO and the chain
       buffer stay paired and no snapshot is written while an older one waits.
   * - CR-2 chain entries outlive their session
     - A chain capture session is aborted with two vectors in the chain buffer and its drain
       stopped. The next chain capture session on that domain finds the buffer full, its first
       compare waits for ever with a fail count of 0, nothing is drained and the program hangs.
       With one stale entry, the first failing window of the next session shows the old vector.
     - high
     - The sequencer start of every LOGIC session empties the chain buffer with the fail FIFO,
       whatever its mode, and the chain fields read zero from an accepted START until then.
     - ``top_chain_abort_drain``: an abort during a chain drain with both buffer entries full,
       then a chain capture session with a fault on the same domain, whose verdict, fail log and
       vectors are compared with the model's. ``top_chain_abort_wait``: an abort while the
       sequencer waits for chain buffer room. ``cluster_chain_after_abort``: the same order in
       one domain cluster.
   * - CR-3 vector kept when its entry is dropped
     - The register fail log is full when an entry with the chain flag arrives and the chain log
       has room. The entry is dropped and its vector kept, so every later flagged entry shows the
       vector of the one before it.
     - medium
     - One decision takes an entry and its vector, each with a pop in the same cycle counted as
       room, and the stored flag records whether the vector was kept.
     - ``regs_chain_log``: the fail log full with the chain log not full, the chain log full,
       and a pop in the arrival cycle, checking that every vector belongs to its entry.
       ``top_chain_log_full``: a full chain log and a full fail log at the top level.
   * - CR-4 chain table read error ends healthy members
     - A group member's context gets SLVERR on the group's chain table. The table read rule of
       group sessions ends every member with ERROR, so a fault-free member that passes alone
       reports ERROR. After ENDED the same error gives FAIL or ERROR depending on when it is
       read.
     - medium
     - A chain table read serves the log only. An error on it changes no verdict and ends no
       session, the entry is logged with its chain flag clear and removed, and the error beats
       are counted in ``AXI_ERRORS``.
     - ``top_chain_slverr_run`` and ``top_chain_slverr_ended``: SLVERR on a chain table read
       before and after ENDED in a session of one domain. ``top_chain_slverr_group``: the same
       in a group session. Each checks the model's verdicts, the entry logged with its flag
       clear and the error counted. ``sched_chain_*`` in the scheduler testbench: the order of
       the drain, table errors in single and group sessions, and an abort in a drain.
   * - CR-5 JTAG chain session cannot be aborted
     - No program runs. A tester starts a chain capture session over JTAG and stops removing
       entries. The chain buffer fills, the domain stays isolated with its clocks off for ever,
       and ``abort_req`` has no effect while no program runs.
     - medium
     - ``abort_req`` or the software abort while no program runs raises the abort line of every
       endpoint busy with a session that the scheduler did not admit, until that endpoint and
       its channel are idle. Repair sessions keep their rules.
     - ``top_chain_jtag_abort``: a chain capture session started over JTAG and left undrained,
       then ``abort_req``. The domain is checked to return to function through reset with
       ABORT, and a program started afterwards runs. ``sched_abort_idle``: the abort lines of
       the scheduler for busy endpoints that it did not admit while no program runs.
