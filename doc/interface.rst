======================================
Japonica-LBIST Interface Specification
======================================

.. sectnum::
   :depth: 3

Japonica-LBIST is an in-field logic self-test subsystem for four scan domains. A scheduler
reads a test program over AXI4 and admits test sessions under a power budget. It streams the
configuration, PRPG seeds and golden signatures over a 32-bit packet ring to one endpoint per
domain. Each endpoint isolates its domain, shifts pseudo-random patterns into 512 scan chains
through clock enables, compacts and compresses the responses, compares the signature at the end
of every compare window, and returns the domain to function through reset. A logic session
launches its at-speed transitions either on capture or on the last shift pulse. Verdicts reach the
registers, the interrupt line and the safety fault collector. Domains built from one netlist can
run as a group, whose configuration, mask and tables are sent once and applied by every member. A
diagnosis session can also record which chains failed in each failing window. A tester can reach
the ring over JTAG once it has passed a PRESENT-80 challenge-response unlock.

The units and the ring order are shown below.

.. code-block:: text

              APB4 --> jlb_regs <---------------+             OTP key, TRNG
                          | config, status      |                  |
   AXI4 (read) <--> jlb_sched --- verdicts -----+    JTAG --> jlb_auth (TAP, unlock engine)
                          | four request channels, group channel   | external channel
                          v                                        v
                    jlb_snet_host --> node 0 --> node 1 --> node 2 --> node 3 --+
                          ^             |          |          |          |      |
                          +-------------+----------+----------+----------+------+
                                        v          v          v          v
                          jlb_domain: jlb_snet_node, jlb_ep, jlb_dp (jlb_prpg, jlb_seq,
                                      jlb_mask, jlb_cmp) and jlb_iso
                                        | scan in and out, scan enable, clock enable,
                                        v isolation and reset handshakes
                                   scan domain (outside the block)

Ports, Clocks and Resets
========================

Block Ports
-----------

Every port of ``jlb_top`` is listed below. Inputs marked asynchronous are synchronized inside with
two flops. Each level of ``key_on``, ``key_off``, ``abort_req``, ``dom_iso_ack``, ``dom_rst_ack``
and ``dom_pwr_on`` must be held for at least two ``clk`` periods. The reset value is the value an
output takes while ``por_n`` is low and keeps until the logic behind it leaves reset.

.. list-table:: Ports of jlb_top
   :header-rows: 1
   :widths: 22 6 10 8 12 42

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Description
   * - ``clk``
     - in
     - 1
     - ``clk``
     - ``-``
     - Controller, ring and scan clock, 450 MHz
   * - ``tck``
     - in
     - 1
     - ``tck``
     - ``-``
     - JTAG test clock, 50 MHz
   * - ``por_n``
     - in
     - 1
     - async
     - ``-``
     - Power-on reset, active low
   * - ``rst_n``
     - in
     - 1
     - async
     - ``-``
     - Controller reset, active low
   * - ``trst_n``
     - in
     - 1
     - async
     - ``-``
     - TAP reset, active low
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - ``clk``
     - ``-``
     - APB4 transfer control
   * - ``apb_paddr``
     - in
     - 12
     - ``clk``
     - ``-``
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - ``clk``
     - ``-``
     - Write data, byte strobes, protection (accepted, not checked)
   * - ``apb_prdata``
     - out
     - 32
     - ``clk``
     - 0
     - Read data
   * - ``apb_pready``
     - out
     - 1
     - ``clk``
     - 0
     - Transfer completes. Held low while the controller is in reset.
   * - ``apb_pslverr``
     - out
     - 1
     - ``clk``
     - 0
     - Error on an unmapped address or a write to a read-only register
   * - ``axi_ar*``
     - out
     - AXI4
     - ``clk``
     - ``arvalid`` 0
     - Read address channel. ``arid`` 0, ``arsize`` 3, ``arburst`` INCR, ``arlen`` at most 15.
   * - ``axi_r*``
     - in, ``rready`` out
     - AXI4, data 64
     - ``clk``
     - ``rready`` 0
     - Read data channel
   * - ``jtag_tms``, ``jtag_tdi``
     - in
     - 1
     - ``tck``
     - ``-``
     - JTAG mode select and data in
   * - ``jtag_tdo``, ``jtag_tdo_en``
     - out
     - 1
     - ``tck``
     - 0
     - JTAG data out and its output enable
   * - ``trng_valid``, ``trng_data``
     - in
     - 1, 64
     - ``clk``
     - ``-``
     - Random word from the TRNG
   * - ``trng_ready``
     - out
     - 1
     - ``clk``
     - 0
     - Random word taken
   * - ``otp_key_valid``, ``otp_key``
     - in
     - 1, 80
     - ``clk``
     - ``-``
     - Device key from the OTP
   * - ``key_on``, ``key_off``, ``abort_req``
     - in
     - 1
     - async
     - ``-``
     - Triggers and the safety manager's abort
   * - ``fc_event_valid``
     - out
     - 1
     - ``clk``
     - 0
     - One-cycle pulse per ended session
   * - ``fc_event_domain``, ``fc_event_verdict``
     - out
     - 2, 3
     - ``clk``
     - 0
     - Domain and verdict of the event
   * - ``fc_alarm``
     - out
     - 1
     - ``clk``
     - 0
     - Alarm to the fault collector
   * - ``irq``
     - out
     - 1
     - ``clk``
     - 0
     - Interrupt, level
   * - ``dom_scan_in[d]``
     - out
     - 4 x 512
     - ``clk``
     - 0
     - Scan-in of chain c of domain d, registered
   * - ``dom_scan_out[d]``
     - in
     - 4 x 512
     - ``clk``
     - ``-``
     - Scan-out of chain c of domain d
   * - ``dom_scan_en[d]``
     - out
     - 4
     - ``clk``
     - 0
     - Scan enable, registered
   * - ``dom_clk_en[d]``
     - out
     - 4
     - ``clk``
     - 1
     - Clock enable of the domain's clock gate, registered
   * - ``dom_iso_req[d]``, ``dom_rst_req[d]``
     - out
     - 4
     - ``clk``
     - 0
     - Isolation and reset requests, four-phase handshakes
   * - ``dom_iso_ack[d]``, ``dom_rst_ack[d]``
     - in
     - 4
     - async
     - ``-``
     - Isolation and reset acknowledges
   * - ``dom_pwr_on[d]``
     - in
     - 4
     - async
     - ``-``
     - Domain powered

Scan Enable Timing
------------------

A domain that runs launch-on-shift (LOS) sessions, or launch-on-capture (LOC) sessions with a
settle ``S`` of 0, sees ``dom_scan_en`` change between two clock pulses one ``clk`` cycle apart
(`Launch on Shift`_, `Patterns and Phases`_). The integrator must then distribute
``dom_scan_en`` to every scan flop of the domain within one ``clk`` period. A domain that cannot
meet this runs only LOC sessions with ``S`` of 1 or 2. The integrator states the property per
domain in the ``jlb_top`` parameter below.

.. list-table:: Scan enable parameter of jlb_top
   :header-rows: 1
   :widths: 20 14 10 56

   * - Parameter
     - Type
     - Default
     - Meaning
   * - ``ScanEnOneCycle``
     - ``logic [3:0]``
     - ``4'hF``
     - Bit ``d`` is 1 when the scan enable of domain ``d`` settles in one ``clk`` period.

``jlb_top`` passes all four bits to ``jlb_sched`` (parameter ``ScanEnOneCycle``) and to
``jlb_regs``, which shows them in ``SCAN_EN_ONE_CYCLE``. Bit ``d`` goes to ``jlb_domain`` ``d``,
which passes it to its ``jlb_ep`` (parameter ``ScanEnOneCycle``, 1 bit, default 1).

A LOGIC session breaks the launch rule on domain ``d`` when ``launch_shift`` is 1 or ``settle`` is
0 while bit ``d`` of ``ScanEnOneCycle`` is 0. The scheduler skips every descriptor that breaks the
rule on its domain or on any member of its group (`Admission`_, `Group Admission`_), and the
endpoint refuses such a START from any route (`Session States`_), so no session that breaks the
rule ever runs.

Clocks
------

``clk`` runs every unit, the ring and the scan domains' clock gates. ``tck`` runs only the TAP
side of ``jlb_auth``. The two clocks are asynchronous, and every crossing between them goes
through the bundled-data handshake of `Handshake Clock Crossing`_.

Resets
------

Each reset is asserted asynchronously at the ports and released synchronously to its clock.
The table below gives what each reset clears and what it keeps.

.. list-table:: Resets
   :header-rows: 1
   :widths: 16 42 42

   * - Reset
     - Clears
     - Keeps
   * - ``por_n``
     - Everything.
     - Nothing.
   * - ``rst_n``
     - Every ``clk`` register of the registers, scheduler, ring host, nodes, endpoints,
       datapaths and the unlock engine.
     - The unlock failure count and lockout, and the isolation state (``dom_iso_req``) of every
       domain.
   * - ``trst_n``
     - The TAP and every ``tck`` register. External access is relocked.
     - Every ``clk`` register.
   * - ``dom_pwr_on[d]`` low
     - The endpoint and datapath of domain ``d``.
     - The ring node of domain ``d``, which keeps forwarding, and the isolation state of domain
       ``d``.

Edges of ``clk`` after a change of a reset pin or of ``dom_pwr_on`` are counted from that change,
here and in every later section on resets, edge 1 being the first rising edge of ``clk`` after it.
A change within the setup time of edge 1 may be seen one edge later.

Inside the block the resets follow the rules below. They are checked on the synthesized
netlist, as the synthesis document describes in its section Reset Structure.

* Every asynchronous reset or set input of a register is driven by ``por_n``, ``rst_n`` or
  ``trst_n``, or by the last flop of a reset synchronizer, through buffers and inverters only.
* Resets are combined only at the input of a reset synchronizer. The controller reset combines
  ``por_n`` and ``rst_n``, and the ``tck`` reset of the unlock unit combines ``trst_n`` and
  ``por_n``.
* The TAP controller is the one exception. It is reset by ``trst_n`` and ``por_n`` combined by
  a gate with no register in its cone, because IEEE 1149.1 has TMS sampled on the first TCK
  edge after TRST* rises.
* A register reset by ``por_n`` alone takes its inputs only from ports, from registers reset by
  ``por_n`` alone or not reset, from synchronizers, and from registers whose reset follows
  ``rst_n`` on ``clk`` edges. A register that ``rst_n`` clears asynchronously must not reach
  such an input, so that ``rst_n`` never changes it inside its setup window.
* The scheduler and the unlock engine take the controller reset through a two-flop
  synchronizer cleared by ``por_n``. Their registers enter reset at the second ``clk`` edge
  after the controller reset asserts and leave it two edges after the controller reset is
  released. In the scheduler this sampled reset clears every register with a reset apart from
  the read port, which only ``por_n`` clears, and the registers that pass reports on to the fault
  collector and the register block (``fc_event_*``, the verdict, repair verdict, memory fail
  flags and fail log reports). Those take the controller reset at once, so the ports they
  drive are quiet from the assertion on. The repair requests and the power return detection
  take the sampled reset like the admission that reads them.
* The endpoint, datapath, memory BIST engine and repair chain controller of domain ``d`` take
  the cluster reset, a two-flop synchronizer cleared by ``por_n`` that samples the controller
  reset and the synchronized ``dom_pwr_on[d]``. They enter reset at the second ``clk`` edge
  after the controller reset asserts or the synchronized ``dom_pwr_on[d]`` falls, and leave it
  two edges after both are high again.

The ports behave as follows during and after each reset alone.

.. list-table:: Ports during and after a reset
   :header-rows: 1
   :widths: 16 42 42

   * - Reset
     - During
     - After release
   * - ``rst_n``
     - ``apb_pready`` is low, so no APB transfer completes. ``axi_arvalid`` stays high until
       ARREADY if an address was presented at the assertion. A read that the scheduler
       selected before its own reset asserted can still be presented at edge 1 or 2, and no
       new address is presented after that. ``axi_rready`` stays high for at least two edges
       after the assertion and then while any read beat is owed or an address is presented,
       and falls on a clock edge once the count is zero (`Memory Reads after rst_n`_).
       ``fc_event_valid``, ``fc_alarm`` and ``irq`` are low. ``dom_rst_req`` is low from the
       fifth ``clk`` edge after the assertion (`Isolation Resets`_). From the second
       ``clk`` edge after the assertion, ``dom_clk_en`` is high, ``dom_scan_en`` is low,
       ``dom_scan_in`` is zero and the memory and repair outputs other than
       ``dom_repair_done`` have their reset values. ``dom_iso_req`` can still rise or fall at
       the first two ``clk`` edges after the assertion and fall at the third
       (`Isolation Resets`_), and keeps its value from then on. ``dom_repair_done`` keeps its
       value unless a repair update is given at the first edge (`Memory and Repair Requests
       that Meet`_). ``trng_ready`` is low. The TAP keeps running, and a
       ring access that was under way completes with a link error.
     - An APB access in the first cycle is served after at most two wait cycles. ``axi_rready``
       is high from the third edge
       after the release of the controller reset. The scheduler accepts and discards the beats
       still owed and issues its first AXI read once none is outstanding and no address is
       presented (`Memory Reads after rst_n`_). No fault collector event is given for a session that the
       reset cut short. Every isolated domain is reset and then released. The ring host sends
       SYNC ahead of the first request to each endpoint.
   * - ``trst_n``
     - ``jtag_tdo_en`` is low. The ``clk`` ports are unaffected, but a ring access of the
       tester is refused from the relock on.
     - The TAP leaves Test-Logic-Reset on the first ``tck`` edge with ``jtag_tms`` low, with
       IDCODE selected. The tester must request a new challenge and unlock again.
   * - ``por_n``
     - Every output has the reset value given in the port table, and ``dom_iso_req`` is low.
       The TAP is in Test-Logic-Reset.
     - As after ``rst_n``, with no read counted as outstanding. The failure count is zero and
       access is locked. The TAP stays in Test-Logic-Reset at least until the third rising
       edge of ``tck`` after the release (`Unlock Resets`_).
   * - ``dom_pwr_on[d]`` low
     - ``dom_clk_en[d]`` is high and ``dom_scan_en[d]`` low. ``dom_iso_req[d]`` can still rise
       or fall at the first four ``clk`` edges after the pin falls and fall at the fifth
       (`Isolation Resets`_), and keeps its value from then on. The host fails every
       outstanding request to ``d``, and a session on ``d`` ends with ERROR. Other domains are
       not affected.
     - If domain ``d`` was isolated, it is reset and then released. The host sends SYNC to
       ``d`` before any other request.

Scan Network
============

The scan network is a unidirectional 32-bit ring. The host (``jlb_snet_host``, node 15) drives
node 0, each node drives the next, and node 3 drives the host. Every node has one register
stage, so a word moves one node per cycle and no combinational path runs from a node's ring
input to its ring output. The link has no backpressure. The host is the only terminator. It
consumes every word that comes back, and a packet that no node took returns to it as
undeliverable. Requests (WRITE, READ, SYNC) go from the host to one endpoint, group requests
(GWRITE, GSYNC) go to every member of a group, and responses (STATUS, NACK, RDATA) go from an
endpoint to the host. Delivery is go-back-N with a window of 4 requests per destination and one
of 4 group requests (`Broadcast to Identical Domains`_).

Link and Packets
----------------

A link is a ``ring_flit_t`` and carries one word per cycle. Its fields are listed below.

.. list-table:: Link fields
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - The word is present.
   * - ``sop``
     - 1
     - First word of a packet (the header).
   * - ``eop``
     - 1
     - Last word of a packet (the trailer).
   * - ``data``
     - 32
     - Header, payload or trailer word.

A packet is a header, 0 to 16 payload words and a trailer, with ``sop`` on the header and
``eop`` on the trailer. The shortest packet is two words. Words of a packet sent by the host are
normally contiguous, but idle cycles can appear inside a packet when a request channel presents
a payload beat late. Packets inserted by a node are always contiguous. A node never starts a
packet while another packet is open on its output, so the framing of every link is a sequence of
whole packets. Errors are bit flips of ``data``. ``sop`` and ``eop`` are not protected and are
never corrupted.

The header fields (``pkt_hdr_t``) are listed below.

.. list-table:: Header word
   :header-rows: 1
   :widths: 10 10 80

   * - Bits
     - Field
     - Meaning
   * - 31:28
     - ``dst``
     - Destination node, 0 to 3 for endpoints, 15 for the host. Member mask in GWRITE and
       GSYNC.
   * - 27:24
     - ``src``
     - Source node
   * - 23:20
     - ``op``
     - Packet type (``pkt_op_e``)
   * - 19:16
     - ``seq``
     - Sequence number, per destination or in the group space, modulo 16
   * - 15:11
     - ``len``
     - Payload words, or words to read for READ
   * - 10:0
     - ``addr``
     - Word address in the endpoint register space. Group acknowledgement in STATUS and NACK
       (`Group Packets`_).

The trailer holds the response code in bits 31:16 (``resp_code_e``, always ``RESP_OK`` in
requests) and the CRC in bits 15:0. The CRC is CRC-16 with polynomial 0x1021 and initial value
0xFFFF, without reflection or final XOR. It covers the header, the payload words and the upper
16 bits of the trailer, in that order, each word from bit 31 down to bit 0
(``jlb_pkg::crc16_step``). A receiver recomputes it over the same bits and compares it with
trailer bits 15:0.

The response codes (``resp_code_e``) are listed below.

.. list-table:: Response codes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0x0000
     - ``RESP_OK``
     - Applied, or discarded without error where this specification says so.
   * - 0x0001
     - ``RESP_OVERFLOW``
     - Push to a full seed or golden buffer (`Seed and Golden Buffers`_).
   * - 0x0002
     - ``RESP_BUSY``
     - Write of a register that is held while a session is active, or START during a session.
   * - 0x0003
     - ``RESP_BAD_ADDR``
     - Read of an unmapped address, or write to a read-only or unmapped address.
   * - 0x0004
     - ``RESP_REFUSED``
     - START refused by the abort line or by a check of its kind or configuration
       (`Session States`_).
   * - 0x0005
     - ``RESP_BAD_LEN``
     - WRITE or GWRITE with ``len`` 0, READ with ``len`` 0 or above 4.
   * - 0x0006
     - ``RESP_SCAN_EN``
     - LOGIC START refused by the launch rule (`Scan Enable Timing`_).

The packet types of the per-destination streams are listed below. Responses carry ``dst`` 15
and ``src`` equal to the endpoint's node number. RDATA carries ``addr`` 0, and STATUS and NACK
carry the group acknowledgement in ``addr``. GWRITE and GSYNC are given in `Group Packets`_.

.. list-table:: Packet types
   :header-rows: 1
   :widths: 8 10 16 10 30 26

   * - ``op``
     - Name
     - Direction
     - ``len``
     - Payload words
     - ``seq``
   * - 0x1
     - WRITE
     - host to endpoint
     - 1 to 16
     - ``len``, written to ``addr`` to ``addr+len-1``
     - Sequence number of the request
   * - 0x2
     - READ
     - host to endpoint
     - 1 to 4
     - 0
     - Sequence number of the request
   * - 0x3
     - SYNC
     - host to endpoint
     - 0
     - 0
     - Sequence number of the SYNC
   * - 0x8
     - STATUS
     - endpoint to host
     - 1
     - 1, the status word (``status_word_t``)
     - The endpoint's next expected ``seq``
   * - 0x9
     - NACK
     - endpoint to host
     - 0
     - 0
     - The endpoint's next expected ``seq``
   * - 0xA
     - RDATA
     - endpoint to host
     - words read
     - ``len`` read words, word 0 from ``addr``
     - ``seq`` of the READ it answers

Endpoint Link Rules
-------------------

Receive
~~~~~~~

The endpoint link layer (``jlb_ep_link``) writes every word delivered by the node to its receive
buffer as it arrives and computes the CRC one word per cycle. The result is known at the
trailer, so nothing is applied before it. The receive buffer holds the payload of two maximal
packets (32 words) and a queue of four packet descriptors (header, payload count, CRC result).
Only the payload of a packet with a good CRC is committed. Requests are taken from the
descriptor queue in order. A WRITE of ``n`` words occupies the register port for ``n`` cycles
and every other request for one cycle, so the endpoint accepts packets back to back at one word
per cycle and never stalls the node.

A packet with a good CRC is well formed when its destination equals ``DomainId``, its opcode is
WRITE, READ or SYNC, and its payload count equals ``len`` for WRITE and zero for READ and SYNC.
GWRITE and GSYNC follow `Endpoint Group Rules`_.
A packet with more than 16 payload words, or one that finds the receive buffer full, is treated
as having a bad CRC. A ``sop`` inside a packet abandons the packet in progress.

The expected sequence number is zero after reset. After its reset the endpoint drops every WRITE
and READ until its first SYNC, because a copy sent before the reset can still be on the ring with
the ``seq`` that the reset endpoint expects. For a well formed request, the distance ``d`` is
``(seq - expected) mod 16``. The action for every case is given in the table below.

.. list-table:: Endpoint receive rules
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Action
   * - Bad CRC
     - NACK(expected) queued, built with the endpoint's own id. No register, sequence or
       session state changes.
   * - Good CRC, not well formed
     - Dropped, no response.
   * - WRITE or READ before the first SYNC since reset
     - Dropped, no response. No register, sequence or session state changes.
   * - SYNC
     - Expected becomes ``seq + 1``. STATUS pending.
   * - WRITE, ``d = 0``
     - Applied word by word, expected incremented. STATUS pending once the code is known. A
       WRITE with ``len = 0`` applies nothing and is answered with ``RESP_BAD_LEN``.
   * - READ, ``d = 0``
     - Executed, expected incremented, RDATA queued. A ``len`` of 0 or above 4 gives an RDATA
       of no words with ``RESP_BAD_LEN``.
   * - WRITE, ``d`` in 8 to 15
     - Duplicate. Not applied. STATUS pending with the code of the WRITE's own application, so
       a refusal whose STATUS was lost is reported again.
   * - READ, ``d`` in 8 to 15
     - Duplicate. Executed again and RDATA queued. Expected unchanged.
   * - Any request, ``d`` in 1 to 7
     - Out of sequence. Dropped, no response.
   * - NACK or RDATA needed while the transmit queue is full
     - The request is dropped with no state change. It is not applied, expected does not move
       and no response is sent, so the host's timeout recovers it.

Acknowledgement
~~~~~~~~~~~~~~~

The acknowledgement carried by STATUS and NACK is the expected sequence number of the requests
that have completed. A WRITE completes in the cycle its code arrives, a READ when its data is
captured and a SYNC two cycles after its decision. Because the acknowledgement is taken when the
header leaves, it never covers a WRITE whose code is not yet known. RDATA carries the sequence
number of the READ it answers. The group acknowledgement follows the same rule for the group
stream (`Endpoint Group Rules`_).

Transmit Queue
~~~~~~~~~~~~~~

The transmit queue has four slots for NACK and RDATA packets, one for each request the host can
have outstanding, and one STATUS flag. Slots leave in the order they were allocated. A STATUS
leaves only when no slot is waiting, so RDATA and NACK always pass a waiting STATUS. At most one
STATUS waits, and further requests for one while it waits are merged into it. A slot is needed
only when more bad packets arrive than the host can have outstanding.

A packet is offered to the node only when it can be sent one word per cycle without a gap. RDATA
is offered once its read data has been captured, NACK at once. STATUS words are produced from
flops, and the ``seq``, status word and trailer code of a STATUS are taken when its header
leaves. Each payload word is loaded into a register when the word before it leaves, so the next
header can follow a trailer at once. The offered header may change until the node pops it,
because a slot that becomes ready takes precedence over a waiting STATUS. The CRC is computed as
the words leave.

The trailer code of a STATUS is the most severe code of the WRITEs and GWRITEs that completed since
the previous STATUS header left. Severity is the numeric order of the codes, ``RESP_SCAN_EN``
highest. The trailer code of RDATA is its read code and that of NACK is ``RESP_OK``.

A SYNC, WRITE or duplicate WRITE always makes a STATUS pending. No STATUS caused by a status
change is sent between reset and the first SYNC, because the acknowledgement has no meaning for
the host before then. The group requests, and a GSYNC that arrives before the first SYNC, follow
`Endpoint Group Rules`_.

Host Rules
----------

The host keeps for each destination a window of at most 4 outstanding requests, in ``seq``
order, and a 32-word replay buffer for their payload. Sequence numbers start at 0 after reset. A
request is sent once when it enters the window, and each send counts one attempt. The rules
below decide everything else. The group window keeps them with the changes of `Host Group
Rules`_.

* Only STATUS retires WRITE and SYNC entries. STATUS(a) acknowledges every WRITE and SYNC entry
  older than ``a``. A STATUS whose ``a`` is outside the window is ignored. NACK and RDATA never
  retire a WRITE, so a WRITE always completes with the code of the STATUS that acknowledged it.
* A READ is a barrier. Nothing more is sent to a destination while a READ to it waits for
  RDATA, so a READ is always the youngest entry. RDATA(s) answers the READ only if ``s`` equals
  its ``seq``. Other RDATA is ignored.
* A SYNC is a barrier. It is sent only into an empty window, and nothing more is sent to that
  destination until it retires.
* Entries retire in order, one per cycle, and each retired WRITE or READ gives one completion to
  its channel. An answered READ waits behind older WRITEs that still wait for their STATUS.
* NACK(a) makes the host resend from the entry with ``seq`` ``a``, because everything older was
  applied. A NACK whose ``a`` is older than the window resends from the oldest entry. A NACK
  whose ``a`` equals the next ``seq`` resends nothing.
* When the oldest entry has not retired for ``response_timeout`` cycles, the host resends from
  the oldest entry.
* A resend sends every entry from its starting point to the youngest, in order, before any new
  request to that destination.
* A request that is due for resending and has used ``attempt_limit`` attempts fails the
  destination. A limit of 0 acts as 1.
* SYNC is sent before the first request after reset, after a failure and after the domain's
  power returns. It uses the next ``seq``.
* The first SYNC after a power loss of the domain leaves the host no earlier than
  ``response_timeout`` cycles after the last cycle in which ``dom_pwr_on[d]`` was low, so the
  ring holds no request or response from before the loss. Power that has stayed low since the
  host's reset is no loss, because the ring and the endpoints leave reset empty.
* Responses with a bad CRC, a wrong length or a ``src`` above 3 are dropped.

When a destination fails, every outstanding entry completes with ``link_error``, one per cycle,
and ``host_regs_link_error_p[d]`` pulses once. If the failing entry was a SYNC, the next request
to that destination is taken from its channel and completed with ``link_error`` without being
sent, and the following request starts a new SYNC. A domain whose endpoint never answers
therefore fails every request and never hangs a channel.

A request that fails with ``link_error`` may have been applied, because the endpoint can apply
the last attempt and lose its STATUS. It is never applied twice, and no later request is applied
before the SYNC that follows the failure.

A STATUS that acknowledges several writes gives each of them its code, the most severe of the
group. A STATUS lost to an error can take a refusal code with it. The write is then resent, and
the STATUS for its duplicate carries the write's own code again, so the write completes with the
code it was applied with.

``response_timeout`` must be longer than the longest round trip, including the wait for an
insertion slot at the node. A shorter timeout is safe but resends requests whose responses are
still on the way and spends attempts.

Request Channels
----------------

The host serves six request channels. Channels 0 to 3 belong to the scheduler and always
address their own domain (``cmd.dst`` is ignored). Channel 4 belongs to the external access
path and names its domain in ``cmd.dst``. Channel 5 is the scheduler's group channel, whose
``cmd.dst`` is a member mask (`Host Group Rules`_).

A request is a sequence of beats on ``chan_host_req_data`` with a valid/ready handshake. Beat 0
is a ``chan_cmd_t`` with ``op`` WRITE or READ, ``len`` and ``addr``. A WRITE has ``len`` payload
beats after beat 0 and a READ has none. ``chan_host_req_last`` is high on the final beat. Once
``valid`` is high it stays high, with the beat unchanged, until ``ready``. The host takes beat 0
in the cycle after it selects the channel and then one payload beat per cycle while ``valid`` is
high.

Each request gets exactly one completion on ``host_chan_cpl_valid`` with ``host_chan_cpl``, in
request order per channel. The completion fields are listed below.

.. list-table:: Completion fields (chan_cpl_t)
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``op``
     - Op of the request
   * - ``link_error``
     - 1 when the request failed. ``code`` is then ``RESP_OK`` and ``rdata`` 0.
   * - ``code``
     - WRITE: code of the STATUS that acknowledged it. READ: code of its RDATA.
   * - ``rdata``
     - READ: ``rdata[i]`` is the word at ``addr+i`` for ``i`` < ``len``, other words are 0.
       WRITE: 0.

Channel 4 has at most one request outstanding. The host does not select it again until the
completion of its previous request has been given, so its completions stay in order across
domains. A channel 4 request with ``cmd.dst`` above 3 is taken with all its beats, not sent, and
completed with ``link_error``.

Host Arbitration
----------------

The builder sends one packet at a time, one word per cycle. When it is idle, or in the cycle in
which it produces a trailer, it selects the next packet, so packets leave back to back. Resends come
first, round-robin over the destinations and then the group window. Otherwise the builder selects
round-robin, starting after the channel last served, among the channels that have a request waiting
and whose destination can take it. A destination can take a request when its window has fewer than 4
entries, its replay buffer has ``len`` free words for a WRITE, no READ or SYNC is outstanding and no
resend is waiting. The group channel's condition is given in `Host Group Rules`_. A destination that
needs a SYNC takes the channel's turn for the SYNC when its window is empty, and the channel's
request waits. A destination whose domain is powered down, or which is failing its outstanding
requests, takes requests without sending them, and they complete with ``link_error``.

A node drains its insertion FIFO only in cycles in which its input is idle. To keep a saturated
host link from starving the nodes' responses, the builder leaves the ring idle for one cycle
after a packet whose trailer completes a run of 16 or more words without an idle cycle. The host
link therefore carries at most about 0.95 words per cycle.

A selection is checked again in the header cycle. A resend or SYNC that is no longer due is
dropped, and a request that now needs a SYNC first is put back, in each case with one idle cycle
on the ring.

Host Timing
-----------

The host latencies are listed below. Cycle 0 is the cycle named in the first column. Further
completions caused by the same response follow one per cycle. A destination is free when it can
take the request under `Host Arbitration`_, as a powered-down destination can, and the latencies
hold from the first cycle after reset.

.. list-table:: Host latencies
   :header-rows: 1
   :widths: 42 42 16

   * - From
     - To
     - Cycles
   * - ``chan_host_req_valid`` of beat 0, builder idle, destination free
     - Beat 0 taken (``host_chan_req_ready``)
     - 1
   * - ``chan_host_req_valid`` of beat 0, builder idle, destination free
     - Header on ``host_ring_flit``
     - 2
   * - Trailer of a STATUS on ``ring_host_flit``
     - ``host_sched_status_valid``
     - 2
   * - Trailer of a STATUS or RDATA on ``ring_host_flit``
     - First completion it causes on ``host_chan_cpl_valid``
     - 4
   * - Trailer of any packet with ``dst`` other than 15 on ``ring_host_flit``, except a
       returning GWRITE or GSYNC
     - ``host_regs_undeliverable_p``
     - 2

Status, Power and Safety Test
-----------------------------

Every good STATUS from domain ``d`` pulses ``host_sched_status_valid[d]`` and updates
``host_sched_status[d]``, which holds the newest good status word until the next one.
``host_sched_idle[d]`` is low in the cycle after any of the following, and high otherwise: a
request to ``d`` is outstanding, the builder is sending a packet to ``d``, or a channel shows the
command beat of a request to ``d`` with its valid high (channel ``d`` for its own requests, the
external channel when the command's ``dst`` is ``d``). A request offered but not yet taken
therefore keeps its destination busy. Group entries count as well (`Host Group Rules`_). The
flag is registered and is 1 during reset.

When ``dom_pwr_on[d]`` is low for one cycle or more, the host fails every request outstanding to
``d`` with ``link_error``, one per cycle, and takes new requests to ``d`` without sending them,
failing them the same way. No ``host_regs_link_error_p`` pulse is given for a power loss.
Instead, ``host_regs_power_fail_p[d]`` pulses once for every request to ``d`` that completes with
``link_error`` while ``dom_pwr_on[d]`` is low, or afterwards while the flush that the power loss
started is still failing entries. The pulse is in the cycle after the completion leaves the
window, which is the cycle of ``host_chan_cpl_valid``. SYNC entries have no completion and give
no pulse. The register block counts the pulses in ``POWER_FAILS``. When
``dom_pwr_on[d]`` rises, the next request to ``d`` is preceded by SYNC. Group entries are failed
by a power loss as given in `Host Group Rules`_.

The safety-test control in ``host_cfg_t`` corrupts one request. While ``inject_arm`` is high, the
next request packet sent with ``op`` equal to ``inject_op`` to destination ``inject_dst`` is sent
with bit 0 of its CRC inverted, whether it is a first send or a resend (``inject_op`` can be SYNC).
``host_regs_inject_done_p`` pulses in the cycle in which that trailer is built, and the trailer is
on ``host_ring_flit`` one cycle later. For a group request ``inject_dst`` is the member mask. After
the pulse the control is ignored until ``inject_arm`` has been seen low, so one arming corrupts
exactly one packet. The corrupted request is answered by NACK and resent like any other.

Host Ports
----------

The host ports are listed below.

.. list-table:: jlb_snet_host ports
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``regs_host_cfg``
     - in
     - ``attempt_limit``, ``response_timeout`` (cycles), safety-test control
   * - ``host_regs_inject_done_p``
     - out
     - The armed corruption was applied.
   * - ``host_regs_undeliverable_p``
     - out
     - A packet with ``dst`` other than 15 came back, other than a GWRITE or GSYNC.
   * - ``host_regs_link_error_p[d]``
     - out
     - Destination ``d`` ran out of attempts.
   * - ``host_regs_power_fail_p[d]``
     - out
     - A request to ``d`` failed by a power loss, one pulse per request.
   * - ``host_regs_group_link_error_p``
     - out
     - The group window ran out of attempts (`Host Group Rules`_).
   * - ``dom_pwr_on[d]``
     - in
     - Synchronized power of domain ``d``
   * - ``chan_host_req_*``, ``host_chan_req_ready``
     - in, out
     - Request beats per channel
   * - ``host_chan_cpl_valid``, ``host_chan_cpl``
     - out
     - One completion per request, per channel
   * - ``host_sched_status_valid``, ``host_sched_status``
     - out
     - Newest good status word per domain
   * - ``host_sched_idle[d]``
     - out
     - Nothing outstanding, being sent or offered to ``d``, group entries included
   * - ``host_sched_group_idle``
     - out
     - No group entry outstanding, being sent or offered
   * - ``host_ring_flit``
     - out
     - Ring output to node 0, registered
   * - ``ring_host_flit``
     - in
     - Ring input from node 3, registered inside the host

Node
----

A node removes the packets addressed to it and inserts its endpoint's responses. The decision is
taken on the header. A packet whose ``dst`` equals ``NodeId`` while ``dom_pwr_on`` is high goes
to ``node_ep_rx_flit``, word by word, and leaves the ring. All other words pass to
``ring_out_flit``. Group packets follow `Group Delivery at the Node`_.

The endpoint presents the head word of its transmit queue on ``ep_node_tx_flit`` and offers a
packet only when all of it is buffered. The node starts an insertion when ``sop`` is offered, no
packet is open on its output and its insertion FIFO is empty. It then pops one word per cycle
with ``node_ep_tx_ready`` up to ``eop``. Words that arrive to pass during the insertion wait in
the 8-word insertion FIFO, which then drains one word per cycle, with arriving words queued
behind it to keep their order. No new insertion starts until the FIFO is empty. Because the
longest response is 6 words (RDATA of 4), the FIFO never holds more than 6 words.

A packet whose header arrives while ``dom_pwr_on`` is low is passed whole and nothing of it is
delivered. While ``dom_pwr_on`` is low the node starts no insertion. If the endpoint stops offering
words in the middle of an insertion (its cluster reset on a power loss), the node ends the packet
with one word of zero data and ``eop``, which fails the CRC at the host, so the ring never carries
an open packet. The node's reset is the controller reset, so it keeps forwarding while its domain
is powered down.

The node timing is listed below.

.. list-table:: Node timing
   :header-rows: 1
   :widths: 42 42 16

   * - From
     - To
     - Cycles
   * - Word on ``ring_in_flit``, nothing waiting
     - Same word on ``ring_out_flit``
     - 1
   * - Word on ``ring_in_flit`` of a packet for this node
     - Same word on ``node_ep_rx_flit``
     - 1
   * - Word on ``ring_in_flit`` of a group packet for a lower member
     - Same word on ``node_ep_rx_flit`` and on ``ring_out_flit``
     - 1, plus the words waiting in the FIFO on ``ring_out_flit``
   * - ``node_ep_tx_ready`` with ``ep_node_tx_flit.valid``
     - Popped word on ``ring_out_flit``
     - 1
   * - Word on ``ring_in_flit`` during an insertion
     - Same word on ``ring_out_flit``
     - 1 plus the words waiting in the FIFO

The node ports are listed below.

.. list-table:: jlb_snet_node ports
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Dir
     - Meaning
   * - ``NodeId``
     - parameter
     - Node number, 0 to 3
   * - ``dom_pwr_on``
     - in
     - Synchronized domain power, 0 = bypass
   * - ``ring_in_flit``
     - in
     - Ring input
   * - ``ring_out_flit``
     - out
     - Ring output, registered
   * - ``node_ep_rx_flit``
     - out
     - Words of packets for this node, registered
   * - ``ep_node_tx_flit``
     - in
     - Head word of the endpoint's transmit queue
   * - ``node_ep_tx_ready``
     - out
     - Pop of that word

Protocol Findings and Decisions
-------------------------------

The replay protocol was model-checked in Murphi before its RTL was written. The models and what they
leave out are described in the verification document, section Protocol Model Check. The group
window and the rules of `Host Group Rules`_ are covered in `Group Protocol Findings`_. The rules as
first written failed in the four cases below, and the rules of `Host Rules`_ and `Endpoint Link
Rules`_ hold the fixes.

.. list-table:: Model findings
   :header-rows: 1
   :widths: 18 46 36

   * - Case
     - Trace
     - Fix
   * - M-1 READ sees a later WRITE
     - READ (seq 1) and WRITE (seq 2) are sent back to back and both applied. RDATA(1) is
       lost. STATUS(3) cannot retire past the READ. The timeout resends both, and the duplicate
       READ executes after the WRITE, so the READ completes with the WRITE's data.
     - READ is a barrier. Nothing more is sent to the destination until its RDATA arrives.
   * - M-2 RDATA retires an older READ
     - READ (seq 1) and READ (seq 2) are outstanding. RDATA(1) is lost. RDATA(2) acknowledges
       everything older, so READ 1 completes without data.
     - RDATA answers only the READ with its own ``seq`` and retires nothing else. The READ
       barrier also keeps two READs from being outstanding.
   * - M-3 endpoint queue overflow
     - Two WRITEs arrive with bad CRCs and fill the NACK queue. The first NACK makes the host
       resend both, they arrive corrupted again while the second NACK still waits, and a third
       NACK has no room.
     - A request that needs a NACK or RDATA entry when the queue is full is dropped without any
       state change. The timeout recovers it.
   * - M-4 old STATUS after repeated SYNC failures
     - The endpoint does not answer while the host's SYNCs keep failing and their ``seq``
       advances. An old STATUS still on the return link then matches a new request's ``seq``
       and retires it unapplied.
     - ``response_timeout`` must exceed the longest round trip. A SYNC that runs out of
       attempts fails the request waiting behind it, so a dead endpoint fails requests instead
       of hanging the channel.

Two more cases were found in simulation of the RTL. The pipeline model reproduces each with its
fix removed, and passes with the fix.

.. list-table:: Pipeline findings
   :header-rows: 1
   :widths: 18 46 36

   * - Case
     - Trace
     - Fix
   * - P-1 request sent without its SYNC
     - A request is selected while its window is failing its entries, to be taken without a
       send. The flush ends before the header cycle, so the request is sent with a fresh ``seq``
       that the endpoint does not expect. The endpoint drops it as out of sequence and it fails
       later with ``link_error``.
     - The header cycle checks the selection again. A request whose destination now needs a
       SYNC is put back and the SYNC goes first.
   * - P-2 entries survive a short power loss
     - ``dom_pwr_on`` is low for one cycle while 3 requests are outstanding. One entry fails in
       that cycle, the others stay, and after power returns they are resent to the reset
       endpoint without a SYNC.
     - A power loss starts a flush that runs until the window is empty.

The decisions below were taken while writing the models, and each holds in the RTL.

* Only STATUS retires WRITE and SYNC entries. The endpoint sends a waiting NACK or RDATA before a
  waiting STATUS, so if RDATA or NACK retired older writes, a refused write (a START answered
  with ``RESP_REFUSED``, for example) would complete with the code of the RDATA or NACK. The
  models pass either way.
* NACK(a) resends from ``a`` rather than from the oldest entry, because the endpoint has applied
  everything older. Resending from the oldest is also correct, but at high error rates it spends
  the attempts of requests that were already applied.
* A request fails the destination when it is due for resending with its attempts used up,
  whichever entry it is.
* A SYNC takes the next ``seq``. The first SYNC after reset has ``seq`` 0.
* ``link_error`` means the request may have been applied. No protocol can avoid this when the
  last response is lost.
* Channel 4 has one request outstanding, which keeps its completions in order across domains.

Domain Endpoint
===============

Endpoint Structure
------------------

The endpoint ``jlb_ep`` terminates the ring for one domain cluster. It contains three blocks:

* the link layer ``jlb_ep_link``, which follows the rules of `Endpoint Link Rules`_;
* the register file ``jlb_ep_regs``, which holds the session configuration, the static chain
  mask, the seed and golden buffers and the read port;
* the session control ``jlb_ep_session``, which runs isolation, the sequencer and restore, and
  keeps the verdict, the counts and the status word.

The whole endpoint is reset by the cluster reset ``ep_rst_n`` (the controller reset and the
domain's synchronized power flag, sampled on ``clk`` edges), and ``rst_n`` is not used inside
it. A power loss therefore returns every endpoint register to its reset value. The parameter
``DomainId`` sets the node address used in responses and the value of ``EP_ID``. The parameter
``ScanEnOneCycle`` (1 bit, default 1) is the domain's bit of the ``jlb_top`` parameter of `Scan
Enable Timing`_, and the endpoint applies the launch rule with it.

Endpoint Ports
--------------

The datapath ports of ``jlb_ep`` (``ep_dp_*``, ``ep_seq_*``, ``ep_cmp_*``, ``seq_ep_*`` and
``cmp_ep_*``) are the counterparts of the ports of ``jlb_dp`` in `Datapath Ports`_. The other
ports are listed below.

.. list-table:: Ports of jlb_ep
   :header-rows: 1
   :widths: 34 7 10 49

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``, ``ep_rst_n``
     - in
     - 1
     - Clock, controller reset and cluster reset
   * - ``node_ep_rx_flit``
     - in
     - flit
     - Words of packets for this node
   * - ``ep_node_tx_flit``, ``node_ep_tx_ready``
     - out, in
     - flit, 1
     - Head word of the transmit queue and its pop
   * - ``sched_ep_abort``
     - in
     - 1
     - Abort line from the scheduler, registered once inside
   * - ``ep_sched_idle``
     - out
     - 1
     - No active session (`Session States`_). Reset value 1.
   * - ``ep_iso_timeout``
     - out
     - 16
     - Handshake timeout for ``jlb_iso`` in units of 16 cycles, from ``EP_CFG2``
   * - ``ep_iso_isolate_req``, ``ep_iso_restore_req``
     - out
     - 1
     - Isolation and restore requests to ``jlb_iso``
   * - ``iso_ep_isolated``, ``iso_ep_restored``, ``iso_ep_error``, ``iso_ep_in_function``
     - in
     - 1
     - Handshake state from ``jlb_iso`` (`Isolation Ports`_)

The link layer talks to the register file over the internal interface below. It is given here
because the ring testbench drives it from a register model.

.. list-table:: Link layer register interface
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Timing
   * - ``link_ep_wr_valid``, ``link_ep_wr_addr``, ``link_ep_wr_data``
     - out
     - One applied WRITE word per cycle, at consecutive addresses, with no gap inside a WRITE.
   * - ``link_ep_wr_last``
     - out
     - High with the last word of a WRITE.
   * - ``link_ep_wr_group``
     - out
     - High with every word of a GWRITE, low with every word of a WRITE.
   * - ``ep_link_wr_code``
     - in
     - Code of the whole WRITE, valid in the cycle after ``link_ep_wr_last``.
   * - ``link_ep_rd_valid``, ``link_ep_rd_addr``, ``link_ep_rd_len``
     - out
     - One-cycle request for 1 to 4 words. Duplicate READs are presented again.
   * - ``ep_link_rd_data``, ``ep_link_rd_code``
     - in
     - Read words and code, valid in the cycle after ``link_ep_rd_valid``. Word 0 is at
       ``link_ep_rd_addr``. Unused words must be zero.
   * - ``ep_link_status``
     - in
     - Current status word, taken when a STATUS header leaves.
   * - ``ep_link_status_req_p``
     - in
     - Makes a STATUS pending.

Endpoint Registers
------------------

Addresses are word addresses in the endpoint's register space. A WRITE of ``len`` words writes
``len`` consecutive addresses, and each word is checked on its own. The response code of the
WRITE is the most severe code of its words, and refused words are not applied while the others
are. A READ of an unmapped address returns zero for that word and ``RESP_BAD_ADDR`` for the
whole READ. A WRITE to a read-only or unmapped address returns ``RESP_BAD_ADDR``. The map is
given in the table below.

.. list-table:: Endpoint register map
   :header-rows: 1
   :widths: 9 16 7 36 12 20

   * - Address
     - Name
     - Access
     - Fields
     - Reset
     - Refusals
   * - 0x000
     - EP_ID
     - RO
     - ``0x4A4C0000`` or the domain identifier
     - ``0x4A4C000d``
     -
   * - 0x001
     - EP_CFG0
     - RW
     - ``reseed_interval[31:24]``, ``chain_capture[23]`` (`Chain Capture Configuration`_),
       ``launch_shift[22]`` (0 LOC, 1 LOS), ``window_reset[21]``, ``settle[20:19]``,
       ``divider_m1[18:16]``, ``chain_len_m1[15:8]``, other bits reserved
     - ``0x01000000``
     - BUSY while active
   * - 0x002
     - EP_CFG1
     - RW
     - ``window_len[31:16]``, ``pattern_count[15:0]``
     - ``0x00010001``
     - BUSY while active
   * - 0x003
     - EP_CFG2
     - RW
     - ``handshake_timeout[15:0]`` (units of 16 cycles)
     - ``0x0000FFFF``
     - BUSY while active
   * - 0x010 to 0x01F
     - EP_MASK0 to EP_MASK15
     - RW
     - Word ``i`` bit ``j`` masks chain ``32i + j`` (1 = masked)
     - 0
     - BUSY while active
   * - 0x020
     - EP_SEED_LO
     - RW
     - PRPG seed bits 31:0, staging
     - 0
     -
   * - 0x021
     - EP_SEED_HI
     - RW
     - PRPG seed bits 63:32, staging
     - 0
     -
   * - 0x022
     - EP_SEED_PUSH
     - WO
     - Mask seed. Pushes ``{SEED_HI, SEED_LO, data}``. Reads zero.
     -
     - OVERFLOW when full
   * - 0x023
     - EP_GOLDEN_LO
     - RW
     - Golden bits 31:0, staging
     - 0
     -
   * - 0x024
     - EP_GOLDEN_PUSH
     - WO
     - Golden bits 63:32. Pushes ``{data, GOLDEN_LO}``. Reads zero.
     -
     - OVERFLOW when full
   * - 0x030
     - EP_CTRL
     - RW
     - ``tag[15:8]``, ``start[0]``. Reads the current session tag, start reads 0.
     - 0
     - REFUSED, BUSY
   * - 0x031
     - EP_STATUS
     - RO
     - Status word (`Status Word`_)
     - tag 0, IDLE, NONE
     -
   * - 0x032
     - EP_COUNTS0
     - RO
     - ``goldens_used[31:16]``, ``seeds_used[15:0]``
     - 0
     -
   * - 0x033
     - EP_COUNTS1
     - RO
     - ``windows_failed[31:16]``, ``patterns_done[15:0]``
     - 0
     -
   * - 0x034
     - EP_FAIL_REMOVE
     - WO
     - ``index[7:0]``. Removes the fail FIFO head, with its chain buffer entry, if its index
       matches. Reads zero.
     -
     -
   * - 0x035
     - EP_BUFFERS
     - RO
     - ``seed_count[1:0]``, ``golden_count[9:8]``, ``seq_busy[16]``, ``seq_stall[17]``,
       ``cmp_idle[18]``, ``chain_count[21:20]``
     - 0x40000
     -
   * - 0x036
     - EP_GO
     - WO
     - ``go[0]``. Starts a group session waiting in WAIT_GO (`Group Writes to the Registers`_).
       Reads zero.
     -
     -
   * - 0x038
     - EP_FAIL_HEAD0
     - RO
     - ``valid[31]``, ``overflow[30]``, ``kind[29]`` (`Endpoint Additions`_), ``chain[28]``,
       ``index[23:16]``, ``window_index[15:0]``
     - 0
     -
   * - 0x039
     - EP_FAIL_HEAD1
     - RO
     - ``count[19:16]``, ``last_pattern[15:0]``
     - 0
     -
   * - 0x03A, 0x03B
     - EP_FAIL_HEAD2, 3
     - RO
     - Signature bits 31:0 and 63:32
     - 0
     -
   * - 0x03C, 0x03D
     - EP_SIGNATURE0, 1
     - RO
     - Last snapshot bits 31:0 and 63:32
     - 0
     -
   * - 0x070 to 0x07F
     - EP_CHAIN0 to EP_CHAIN15
     - RO
     - Word ``i`` bit ``j`` is bit ``32i + j`` of the chain vector of the fail FIFO head
       (`Endpoint Chain Registers`_)
     - 0
     -

A session is active from an accepted START until ENDED, that is in ISOLATE, WAIT_GO, RUN, DRAIN and
RESTORE. The fail FIFO fields, the chain fields, ``fail_count`` and ``fail_overflow`` read as zero
from an accepted START until the sequencer is started, so nothing of the previous session shows
under the new tag.

Seed and Golden Buffers
-----------------------

Each buffer holds two entries. The head seed entry is offered to the sequencer and the head
golden entry to the compare unit, and each is removed when taken. The rules are listed below.

* A push to a buffer that holds two entries is answered with ``RESP_OVERFLOW`` and not applied.
  The count is taken before any pop in the same cycle. During an active session the overflow
  also ends the session with ERROR.
* Both buffers are emptied when the session enters ENDED, in every cycle in which the registered
  abort line is high, and by an applied write to ``EP_CFG0`` to ``EP_CFG2`` or to a mask word.
* The staging registers ``EP_SEED_LO``, ``EP_SEED_HI`` and ``EP_GOLDEN_LO`` keep their value
  after a push. The seed and golden push registers are adjacent, so one 5-word WRITE at
  ``EP_SEED_LO`` pushes one seed entry and one golden entry.

Session States
--------------

A session is started by a write of ``EP_CTRL`` with ``start`` set. The START is accepted only
when no session is active, the abort line is low, ``pattern_count``, ``window_len`` and
``reseed_interval`` are all non-zero, and the configuration does not break the launch rule of
`Scan Enable Timing`_. An accepted START records the tag, sets the verdict to NONE, clears the
four counts and enters ISOLATE. The states of a session of one domain are listed below. A group
session also passes through WAIT_GO between ISOLATE and RUN (`Group Writes to the Registers`_).

.. list-table:: Session states
   :header-rows: 1
   :widths: 14 10 76

   * - State
     - Code
     - Behaviour and exit
   * - IDLE
     - 0
     - Reset state. Left by an accepted START.
   * - ISOLATE
     - 1
     - ``ep_iso_isolate_req`` high. On ``iso_ep_isolated`` the sequencer is started
       (``ep_seq_start_p``) and RUN is entered. If ``iso_ep_error`` is high, or a stop condition
       has been seen, RESTORE is entered instead.
   * - RUN
     - 2
     - The sequencer runs. ``seq_ep_done_p`` enters DRAIN. A stop condition enters RESTORE with
       ``ep_seq_abort`` high.
   * - DRAIN
     - 3
     - Waits at least two cycles, then for ``cmp_ep_idle`` high and ``seq_ep_busy`` low, so the
       last window compare has finished. A stop condition enters RESTORE.
   * - RESTORE
     - 4
     - ``ep_iso_restore_req`` high, with ``ep_iso_isolate_req`` still high. ``iso_ep_restored``
       or ``iso_ep_error`` enters ENDED.
   * - ENDED
     - 5
     - Verdict valid. Both isolation requests low. Left by an accepted START.

A stop condition is the registered abort line, a refused push during the session, or
``iso_ep_error``. Once the sequencer has been started, ``ep_seq_abort`` is raised in the cycle
after a stop condition is seen in RUN, DRAIN or RESTORE, and stays high until ENDED. ENDED is
reached whether or not the domain is back in function, and the ``in_function`` bit of the status
word shows which. ``ep_sched_idle`` is high in IDLE and ENDED while ``seq_ep_busy`` is low.

A refused START starts no session, and the tag, verdict, counts, buffers and state are not
changed by it (the abort line empties the buffers on its own, as `Seed and Golden Buffers`_
gives). The refusal is given by the first matching row of the table below, whatever the route of
the START (WRITE on a scheduler channel or on the external channel, or GWRITE).

.. list-table:: START refusals
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Response
   * - Registered abort line high
     - ``RESP_REFUSED`` from a WRITE. From a GWRITE, ``RESP_OK`` and the START is discarded.
   * - A check of the START's kind or configuration fails (zero ``pattern_count``,
       ``window_len`` or ``reseed_interval`` for LOGIC, and the checks of `Endpoint
       Additions`_)
     - ``RESP_REFUSED``
   * - A session is active
     - ``RESP_BUSY``
   * - Kind LOGIC, and ``EP_CFG0`` breaks the launch rule for the domain
     - ``RESP_SCAN_EN``

The launch rule reads ``launch_shift`` and ``settle`` of ``EP_CFG0`` as they are when the START
is applied. MEMORY and REPAIR STARTs ignore ``launch_shift``.

Verdicts
--------

The verdict is fixed when RESTORE enters ENDED, by the first matching row of the table below.

.. list-table:: Verdict
   :header-rows: 1
   :widths: 15 10 75

   * - Verdict
     - Code
     - Condition
   * - ABORT
     - 3
     - The registered abort line was high in any cycle of the session.
   * - ERROR
     - 4
     - ``iso_ep_error`` was seen, or a push was refused for a full buffer.
   * - FAIL
     - 2
     - A window compare reported ``cmp_ep_compare_fail``.
   * - PASS
     - 1
     - The sequencer reached ``seq_ep_done_p`` and every window compared equal.
   * - NONE
     - 0
     - Reset value and from START until ENDED.

A power loss resets the endpoint, so the status word returns to tag 0, IDLE and NONE. The
scheduler reports that session as ERROR itself.

Status Word
-----------

The status word is sent in STATUS and read at ``EP_STATUS``. Its layout is given below.

.. list-table:: Status word
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Meaning
   * - 31:24
     - ``tag``
     - Tag of the last accepted START
   * - 23:21
     - ``state``
     - Session state (`Session States`_, and `Group Writes to the Registers`_ for WAIT_GO)
   * - 20:18
     - ``verdict``
     - Verdict (`Verdicts`_)
   * - 17
     - ``in_function``
     - ``iso_ep_in_function``, the domain is released to function
   * - 16
     - ``fail_overflow``
     - The fail FIFO overflowed in this session
   * - 15:12
     - ``fail_count``
     - Entries in the fail FIFO
   * - 11:8
     - ``windows_failed_low``
     - Bits 3:0 of ``windows_failed``
   * - 7:4
     - ``goldens_used_low``
     - Bits 3:0 of ``goldens_used``
   * - 3:0
     - ``seeds_used_low``
     - Bits 3:0 of ``seeds_used``

The counts are kept by the endpoint from the datapath pulses and cleared by START. A READ returns
the live status word, so a READ that follows a WRITE sees the effect of that WRITE.

A STATUS is made pending by every completed WRITE, duplicate WRITE and SYNC, by their group
counterparts, and by every change of the status word. A change caused by a pattern boundary
(``seq_ep_seed_pop_p`` or ``seq_ep_pattern_p``) is held until the compare of that boundary has
finished, shown by ``cmp_ep_compare_p`` or ``cmp_ep_idle``, so one STATUS carries both the freed
seed entry and the window result. The hold ends after at most 15 cycles even when the compare is
still waiting for its golden entry, so the seed credit is never delayed longer. A later change is
reported by a later STATUS.

Domain Cluster
--------------

The wrapper ``jlb_domain`` contains the ring node, the endpoint, the datapath ``jlb_dp`` and the
isolation unit ``jlb_iso`` of one domain. Its parameter ``DomainId`` sets the node address. The
resets and power flags of the cluster are listed below.

.. list-table:: Cluster resets and power
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Source and use
   * - ``dom_pwr_on_async``
     - Synchronized by two flops, reset by ``rst_n``.
   * - Cluster reset
     - ``rst_n`` and the synchronized power flag, sampled as a request by a two-flop reset
       synchronizer that only ``por_n`` clears at once. It asserts and releases at the second
       ``clk`` edge after the request changes. Resets the endpoint, the datapath, the memory
       BIST engine and the repair chain controller.
   * - ``dom_pwr_on_sync``
     - High when the synchronized power flag is high and the cluster reset has been released.
       Drives the node, ``jlb_iso``, the host and the scheduler, so no packet is delivered to an
       endpoint that is still in reset.
   * - ``rst_n``
     - Resets the node, so it keeps forwarding while its domain is powered down.
   * - ``por_n``
     - Resets ``jlb_iso``, whose isolation state survives ``rst_n`` and power-down.

``iso_seq_force_clk`` enters the sequencer ahead of its clock-enable register, so ``dom_clk_en``
stays a register output and is high during reset and release.

Domain Datapath
===============

Datapath Structure
------------------

The datapath ``jlb_dp`` generates the patterns of one domain cluster, drives the domain's scan
and clock enables, and compresses and checks the responses. It is a structural wrapper of four
units:

* the sequencer ``jlb_seq``, which times the shift and capture phases, reseeding and stalls;
* the PRPG ``jlb_prpg``, a 64-bit ring generator with a phase shifter to the 512 scan inputs;
* the mask unit ``jlb_mask``, which holds the static chain mask and runs the 32-bit mask PRPG;
* the compare unit ``jlb_cmp``, which samples the scan outputs, compacts them, keeps the MISR and
  the window snapshot, compares with the golden signatures and holds the fail log.

Every unit runs on ``clk`` and is reset by the cluster reset. The endpoint holds the session
configuration and the static mask stable while a session is active. The sequencer takes the
limits it needs and the launch mode from ``ep_dp_cfg`` at START.

Datapath Ports
--------------

The ports of ``jlb_dp`` are listed below.

.. list-table:: Ports of jlb_dp
   :header-rows: 1
   :widths: 30 7 10 53

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ep_dp_cfg``
     - in
     - struct
     - Session configuration (``session_cfg_t``), taken at ``ep_seq_start_p``.
   * - ``ep_seq_start_p``
     - in
     - 1
     - Starts a session. Clears the MISR, the counts, the fail log and the chain buffer. Ignored
       while busy or while ``ep_seq_abort`` is high.
   * - ``ep_seq_abort``
     - in
     - 1
     - Level. Stops the session at once (`Abort and Forced Clock`_).
   * - ``iso_seq_force_clk``
     - in
     - 1
     - Drives ``dom_clk_en`` high from the next cycle on, during the domain's reset and release.
   * - ``ep_dp_seed_valid``, ``ep_dp_seed``
     - in
     - 1, 96
     - Head of the seed buffer (``seed_entry_t``).
   * - ``seq_ep_seed_pop_p``
     - out
     - 1
     - The head seed was loaded into the PRPG. The endpoint removes it at the end of the cycle.
   * - ``seq_ep_busy``
     - out
     - 1
     - A session is running, from the second cycle after ``ep_seq_start_p`` to the end of the
       trailing settle.
   * - ``seq_ep_done_p``
     - out
     - 1
     - High in the cycle of the last unload pulse on ``dom_clk_en``.
   * - ``seq_ep_pattern_p``
     - out
     - 1
     - High in the last cycle of each capture phase (a pattern boundary).
   * - ``seq_ep_patterns_done``
     - out
     - 16
     - Capture phases completed in this session.
   * - ``seq_ep_stall``
     - out
     - 1
     - High in every wait cycle (`Waits`_).
   * - ``ep_cmp_golden_valid``, ``ep_cmp_golden``
     - in
     - 1, 64
     - Head of the golden buffer.
   * - ``cmp_ep_golden_pop_p``
     - out
     - 1
     - The head golden is compared in this cycle. The endpoint removes it at the end of the
       cycle.
   * - ``cmp_ep_compare_p``, ``cmp_ep_compare_fail``
     - out
     - 1, 1
     - A window compare finished, one cycle after its pop. ``cmp_ep_compare_fail`` holds the
       result of the last compare until the next one.
   * - ``cmp_ep_idle``
     - out
     - 1
     - No unload slot in the pipeline, no snapshot waiting and no compare in progress.
   * - ``cmp_ep_windows_done``, ``cmp_ep_windows_failed``
     - out
     - 16, 16
     - Windows compared and windows unequal in this session.
   * - ``cmp_ep_snapshot``
     - out
     - 64
     - Last window snapshot.
   * - ``cmp_ep_fail_valid``, ``cmp_ep_fail_head``, ``cmp_ep_fail_head_index``
     - out
     - 1, 96, 8
     - Head of the fail log (``fail_entry_t``) and its running entry index. The head reads zero
       when the log is empty.
   * - ``cmp_ep_fail_count``, ``cmp_ep_fail_overflow``
     - out
     - 4, 1
     - Entries in the fail log (0 to 8), and the overflow flag of the session.
   * - ``ep_cmp_fail_remove_p``, ``ep_cmp_fail_remove_index``
     - in
     - 1, 8
     - Removes the head entry if the index equals ``cmp_ep_fail_head_index``. Any other index
       is ignored.
   * - ``ep_dp_static_mask``
     - in
     - 512
     - Static chain mask, 1 = chain masked.
   * - ``dom_scan_in``
     - out
     - 512
     - Scan inputs, registered.
   * - ``dom_scan_out``
     - in
     - 512
     - Scan outputs, the bit leaving each chain.
   * - ``dom_scan_en``
     - out
     - 1
     - Scan enable, registered. Low outside a test and after reset.
   * - ``dom_clk_en``
     - out
     - 1
     - Clock enable of the domain's clock gate, registered. High outside a test and after reset.

The units talk to each other over the internal signals below. The ``seq_prpg_*`` and
``seq_mask_*`` controls run one cycle ahead of the domain. The ``seq_cmp_*`` signals are aligned
with ``dom_clk_en``.

.. list-table:: Internal datapath signals
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``seq_prpg_load_p``
     - Load the PRPG with ``ep_dp_seed.prpg_seed``. Same cycle as ``seq_ep_seed_pop_p``.
   * - ``seq_prpg_step_p``
     - Step the PRPG and register the phase-shifted state into ``dom_scan_in``.
   * - ``seq_mask_hold_p``
     - Hold ``ep_dp_seed.mask_seed`` for the mask PRPG. Same cycle as ``seq_prpg_load_p``.
   * - ``seq_mask_load_p``
     - Load the mask PRPG from the held mask seed.
   * - ``seq_cmp_unload_p``
     - This cycle is an unload pulse. Also steps the mask PRPG.
   * - ``seq_cmp_window_end_p``, ``seq_cmp_last_pattern``
     - This unload pulse completes a window, and the number of the window's last pattern.
   * - ``mask_cmp_mask``
     - Mask of the sampled unload pulse, 1 = chain not observed.

Patterns and Phases
-------------------

A session of ``P`` patterns runs ``P+1`` shift phases, numbered 0 to ``P``. Shift phase ``j``
loads pattern ``j`` and unloads the response of pattern ``j-1``. Phase 0 only loads and its scan
outputs are not compressed. Phase ``P`` only unloads. A capture phase follows every shift phase
except the last.

A LOGIC session runs in one of two launch modes, set by ``launch_shift``. In launch on capture
(LOC, 0) the capture phase gives a launch and a capture pulse with scan enable low. In launch on
shift (LOS, 1) the last shift pulse launches and one capture pulse follows (`Launch on Shift`_).
The rest of this section gives the LOC sequence.

A shift phase has ``L`` shift pulses. Every pulse is one cycle with ``dom_clk_en`` high followed
by ``D-1`` cycles with it low, and ``dom_scan_en`` is high throughout, so the phase lasts ``L*D``
cycles. The capture phase has the four parts listed below.

.. list-table:: Capture phase
   :header-rows: 1
   :widths: 30 14 14 14

   * - Part
     - Cycles
     - ``dom_clk_en``
     - ``dom_scan_en``
   * - Leading settle
     - ``S``
     - 0
     - 0
   * - Launch pulse
     - 1
     - 1
     - 0
   * - Capture pulse
     - 1
     - 1
     - 0
   * - Trailing settle
     - ``S``
     - 0
     - 1

Without a wait, the first pulse of the next shift phase follows the capture phase directly, so
the pattern time, from the first shift pulse of one phase to the first of the next, is exactly
``L*D + 2 + 2*S`` cycles. With ``S`` of 1 or 2, ``dom_scan_en`` changes only in cycles with
``dom_clk_en`` low. With ``S`` of 0 it changes in the launch and the first shift cycle, so the
domain must meet the integration rule of `Scan Enable Timing`_.

The configuration fields map to the sequence as in the table below.

.. list-table:: Sequence settings
   :header-rows: 1
   :widths: 25 20 55

   * - Setting
     - Field
     - Range and encoding
   * - Chain length ``L``
     - ``chain_len_m1``
     - 1 to 256, field holds ``L-1``
   * - Divider ``D``
     - ``divider_m1``
     - 1 to 8, field holds ``D-1``
   * - Settle ``S``
     - ``settle``
     - 0 to 2. The value 3 is not supported.
   * - Patterns ``P``
     - ``pattern_count``
     - 1 to 65535. 0 is refused at START (`Session States`_).
   * - Reseed interval ``R``
     - ``reseed_interval``
     - 1 to 255. 0 is refused at START (`Session States`_).
   * - Window length ``W``
     - ``window_len``
     - 1 to 65535. 0 is refused at START (`Session States`_).
   * - Launch mode
     - ``launch_shift``
     - 0 LOC, 1 LOS.

Session Start and End
---------------------

Two cycles after the cycle of an accepted ``ep_seq_start_p``, ``dom_clk_en`` falls,
``dom_scan_en`` rises and ``seq_ep_busy`` rises. This lead-in lasts ``S`` cycles, at least one.
The seed of pattern 0 is popped in the cycle after START when it is present, and the first shift
pulse of phase 0 follows the lead-in. A missing seed adds a wait.

After the last pulse of phase ``P`` (in LOC also after its ``D-1`` trailing cycles),
``dom_scan_en`` falls and ``S`` cycles follow with ``dom_clk_en`` low. Then both return to their
outside-test values, ``dom_clk_en`` high and ``dom_scan_en`` low, and ``seq_ep_busy`` falls in the
same cycle. Without a wait, ``seq_ep_busy`` is high from cycle ``t+2`` to cycle ``t+1+T_scan``,
where ``t`` is the cycle of the accepted ``ep_seq_start_p`` and ``T_scan`` is given for each mode
in `In-Run Test Time`_.

Reseed Points
-------------

Pattern ``p`` is a reseed point when ``p mod R = 0``. Its seed entry is ``p/R`` in the order the
entries are pushed, so a session takes exactly ``ceil(P/R)`` entries. The PRPG is loaded from the
seed buffer head at the end of the cycle in which ``seq_ep_seed_pop_p`` is high. That cycle lies
between the last cycle of shift phase ``p-1`` and the second-last cycle of the following capture
phase (the lead-in for ``p = 0``). The pop is decided one cycle ahead, so a seed whose
``ep_dp_seed_valid`` is high three cycles before the first pulse of phase ``p`` is taken without
a wait. Between reseed points the PRPG runs on across patterns, and it also steps in phase ``P``.

Waits
-----

A wait holds the domain after a capture phase (or after the lead-in) with ``dom_clk_en`` low and
``dom_scan_en`` high, so the plant and the signature do not change. ``seq_ep_stall`` is high in
every wait cycle. The next shift phase starts only when both conditions below hold.

* Seed. When the phase starts a reseed point, its seed has been loaded.
* Snapshot. When the phase completes a window, no older window signature is waiting for its
  golden entry, or exactly one is and ``ep_cmp_golden_valid`` is high. In a chain capture session
  the second case also needs a free chain buffer entry (`Chain Buffer Waits`_).

Both conditions are decided ahead of the phase. For the snapshot condition a window signature
counts as waiting from one cycle before the last unload pulse of its window to one cycle after its
golden pop. The golden entry shown to the datapath is
only removed by its own pop, so the one waiting signature is compared before the new window can
take the snapshot register. Short LOS patterns with windows of one pattern therefore wait at some
boundaries even with every golden entry present: with ``(L-1)*D + 2*S`` below 2 (``L`` of 1 or 2
at ``D`` of 1 and ``S`` of 0), a window-ending phase can find two signatures waiting. LOC patterns
and longer LOS patterns never wait for this reason when the golden entries are present. A seed
that arrives during a wait is popped in the cycle after ``ep_dp_seed_valid`` rises, and the first
shift pulse comes two cycles after the pop.

The sequencer counts the divider, the pulses of a phase, the capture steps, the phase number and
the position of the pattern within its reseed interval and its window. No counter is wider than
16 bits. The limits (``L-1``, ``D-1``, ``P-1``, ``R-1``, ``W-1`` and the capture step numbers)
are registered at START, and every decision that feeds ``dom_clk_en``, ``dom_scan_en``, the PRPG
and the compare pipeline is registered.

Abort and Forced Clock
----------------------

In the cycle after ``ep_seq_abort`` is first seen high, ``dom_clk_en`` is high, ``dom_scan_en``
is low and ``seq_ep_busy`` is low. From the cycle in which ``ep_seq_abort`` is high, no unload
slot is passed on and the MISR is not updated again. A snapshot still waiting for its golden
entry is dropped without a compare. The fail log, the counts and the last snapshot keep their
values until the next START. ``cmp_ep_idle`` is high again by the second cycle after
``ep_seq_abort`` rises.

``iso_seq_force_clk`` is combined into the ``dom_clk_en`` register, so the domain clock runs from
the cycle after it rises, whatever the sequencer does.

Launch on Shift
---------------

With ``launch_shift`` set, the last shift pulse of every shift phase launches the transitions,
and exactly one cycle later a single capture pulse with ``dom_scan_en`` low captures the
response, at every divider. The capture phase of a LOS pattern is this capture pulse and the
trailing settle. The domain must meet the integration rule of `Scan Enable Timing`_. The parts of
a LOS pattern are listed below.

.. list-table:: LOS pattern
   :header-rows: 1
   :widths: 30 14 28 14

   * - Part
     - Cycles
     - ``dom_clk_en``
     - ``dom_scan_en``
   * - Shift pulses 1 to ``L-1``
     - ``D`` each
     - 1, then ``D-1`` cycles 0
     - 1
   * - Last shift pulse (launch)
     - 1
     - 1
     - 1
   * - Capture pulse
     - 1
     - 1
     - 0
   * - Trailing settle
     - ``S``
     - 0
     - 1

Without a wait, the pattern time is exactly ``(L-1)*D + 2 + S`` cycles, against ``L*D + 2 + 2*S``
in LOC. With ``L`` of 1 the launch is the only shift pulse and the pattern time is ``2 + S``.
Scan enable is low only in the capture cycle. The cycles of shift phase ``j`` (``j < P``) and of
its capture phase are given below, with ``t`` the cycle of the first shift pulse of the phase.

.. list-table:: LOS cycles of one pattern
   :header-rows: 1
   :widths: 34 12 12 42

   * - Cycle
     - ``dom_clk_en``
     - ``dom_scan_en``
     - Event
   * - ``t + (k-1)*D``, ``k`` = 1 to ``L-1``
     - 1
     - 1
     - Shift pulse ``k``
   * - ``t + (k-1)*D + 1`` to ``t + k*D - 1``
     - 0
     - 1
     - Divider cycles of pulse ``k``, none when ``D`` is 1
   * - ``t + (L-1)*D``
     - 1
     - 1
     - Launch, shift pulse ``L``, the last cycle of the shift phase
   * - ``t + (L-1)*D + 1``
     - 1
     - 0
     - Capture
   * - ``t + (L-1)*D + 2`` to ``t + (L-1)*D + 1 + S``
     - 0
     - 1
     - Trailing settle, none when ``S`` is 0
   * - ``t + (L-1)*D + 2 + S``
     - 1
     - 1
     - First shift pulse of phase ``j+1``, unless a wait comes first

Shift phase ``P`` only unloads and has the same pulse timing: pulses 1 to ``L-1`` of ``D``
cycles each, then the last pulse of one cycle. ``dom_scan_en`` falls in the next cycle, and the
session ends as in `Session Start and End`_. The lead-in, the start latency and the waits are
those of LOC. A wait comes only after the trailing settle, with ``dom_clk_en`` low and
``dom_scan_en`` high, and never between the launch and the capture. Every shift pulse of phases 1
to ``P``, the launch included, is an unload pulse for the compare unit, the mask PRPG and the
MISR, and phase 0 only loads.

The seed of pattern ``p`` is popped in a cycle from the launch cycle of shift phase ``p-1`` to
the second-last cycle of the following capture phase (`Reseed Points`_). With ``S`` of 0 that is
exactly the launch cycle. A seed whose ``ep_dp_seed_valid`` is high three cycles before the first
pulse of phase ``p`` is taken without a wait, as in LOC. No cycle is lost at a reseed with ``S``
of 0, because the PRPG, the mask PRPG and the registered scan-in bits are ready for the first
shift pulse one cycle after the capture. The mask seed of entry ``e`` is loaded into the mask
PRPG at the end of the launch cycle of shift phase ``e*R``. That cycle also holds the step of the
launch pulse at every divider, and the load wins, as for ``D`` of 1 in `Masking`_.

Abort is taken at once in every cycle as in `Abort and Forced Clock`_, the launch and the capture
cycle included. ``dom_clk_en`` and ``dom_scan_en`` stay registered outputs in both modes.

PRPG and Phase Shifter
----------------------

The PRPG is a 64-bit ring generator. With state bits ``r[0]`` to ``r[63]``, one step computes
``r[i] <= r[(i+63) mod 64]`` for every ``i``, XORed with ``r[j]`` for every feedback pair
``(i, j)`` in ``PrpgFeedback`` of ``jlb_tables_pkg``. Its characteristic polynomial and the
derivation of the feedback are given in `PRPG Ring Generator`_.

Chain ``c`` receives the XOR of the three PRPG stages ``PhaseShifterTaps[c]``. The phase-shifted
state is registered into ``dom_scan_in`` at the same clock edge that raises ``dom_clk_en`` for
the matching shift pulse, and the PRPG steps at that edge too. The table below gives the timing
of shift pulse ``k`` of a phase, with ``s_k`` the PRPG state before its ``k``-th step in the
phase and ``t`` the cycle in which ``dom_clk_en`` is high for the pulse.

.. list-table:: Scan-in timing
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - ``t-1``
     - PRPG holds ``s_k``, ``seq_prpg_step_p`` is high.
   * - ``t``
     - ``dom_clk_en`` is high, ``dom_scan_in`` shows the phase-shifted ``s_k``, the PRPG holds
       ``s_(k+1)``. The chains shift at the end of the cycle.
   * - ``t+1`` to ``t+D-1``
     - ``dom_scan_in`` is unchanged.

``s_0`` is the seed at a reseed point, otherwise the state after the last step of the previous
phase. ``dom_scan_in`` changes only at the edge that starts a shift pulse cycle. It and the PRPG
reset to zero, and they keep their values outside a session.

Masking
-------

Chain ``c`` is observed in an unload pulse only when its static mask bit
(``ep_dp_static_mask[c]``) and its expander bit are both zero. The expander bit of chain ``c`` is
the XOR of the three mask PRPG stages ``MaskExpanderTaps[c]``. The mask register takes the OR of
the static mask and the expander bits in the cycle of each unload pulse, so it is aligned with
the sampled scan outputs.

The mask PRPG is a 32-bit Galois LFSR. One step computes
``m <= {m[30:0], 0} ^ (m[31] ? 0x0040_0007 : 0)``, the polynomial x^32 + x^22 + x^2 + x + 1.
It is the reciprocal of the 32-bit entry (taps 32, 22, 2, 1) of the maximum-length tap table
cited in `PRPG Ring Generator`_. A zero state stays zero, so a zero mask seed masks nothing.

The mask seed of seed entry ``e`` is held from the PRPG load of pattern ``e*R``. It is loaded
into the mask PRPG at the end of the last cycle of shift phase ``e*R``, so it is in place before
shift phase ``e*R+1`` unloads that pattern. This also holds for the final unload phase. The mask
PRPG steps once per unload pulse, after that pulse's mask bits have been taken. When the mask
load and the step of the last pulse fall in one cycle (``D = 1``), the load wins.

Compare Pipeline
----------------

The scan outputs of every unload pulse pass through three register stages. The table below gives
the cycle of each step, with ``t`` the cycle in which ``dom_clk_en`` is high for the unload
pulse.

.. list-table:: Compare pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - ``t``
     - ``dom_scan_out`` and the mask bits are registered at the end of the cycle.
   * - ``t+1``
     - The masked sample passes the XOR trees and is registered in the compactor register.
   * - ``t+2``
     - MISR update slot. At a window end the snapshot is written at the same edge.
   * - ``t+3``
     - Earliest golden pop and compare. A failing window is pushed to the fail log at the end of
       the cycle.
   * - ``t+4``
     - Earliest ``cmp_ep_compare_p``.

Compactor output ``j`` is the XOR of the masked scan-out bits of the 24 chains whose column
``CompactorColumns[c]`` contains ``j``. Every chain drives three outputs and all columns are
distinct, so every single- and double-chain error in one shift changes the output.

The MISR takes one step per unload pulse, in the update slot of that pulse, and never in any
other cycle: ``misr <= {misr[62:0], 0} ^ (misr[63] ? 0x1B : 0) ^ comp``. Its polynomial is that
of the PRPG, x^64 + x^4 + x^3 + x + 1. The MISR is cleared at START.

``cmp_ep_idle`` is registered. It is low from the cycle after an unload pulse until the pulse has
left the pipeline, and while a snapshot waits or is being compared, up to and including the cycle
of ``cmp_ep_compare_p``. It is not low in the cycle of the unload pulse itself, so a consumer
that sees ``seq_ep_done_p`` must look at ``cmp_ep_idle`` from the following cycle on.

Windows and Compare
-------------------

Window ``w`` covers patterns ``w*W`` to ``min((w+1)*W, P) - 1``, so the last window ends at the
session's last pattern. At the MISR update that completes the unload of a window's last pattern,
the new signature, the window index and the number of the window's last pattern are written to
the snapshot register. In reset mode (``window_reset`` set) the MISR restarts from zero for the
next window, and in cumulative mode it runs on.

A snapshot waits until ``ep_cmp_golden_valid`` is high. The datapath then raises
``cmp_ep_golden_pop_p`` for one cycle and compares the snapshot with ``ep_cmp_golden`` in that
cycle. ``cmp_ep_compare_p`` follows one cycle later, with ``cmp_ep_compare_fail`` high if the two
differ. ``cmp_ep_windows_done`` and ``cmp_ep_windows_failed`` count at the pop.

A failing window is pushed to the 8-entry fail log as its window index, last pattern and
snapshot signature. Entries get running indices from 0 at START, and the head's index is shown on
``cmp_ep_fail_head_index``. The endpoint removes the head by naming its index.

The first failing window that finds the log full sets ``cmp_ep_fail_overflow``, and from then on
nothing more is logged in the session. Later failing windows are only counted in
``cmp_ep_windows_failed``, so the log always holds the first failing windows without a gap. A
push and a remove in the same cycle are both applied, but the push sees the count before the
remove, so a window that fails while the log is full overflows even if an entry leaves in that
cycle.

Domain Isolation
================

Handshakes
----------

``jlb_iso`` sits between the endpoint and the scan domain. It isolates the domain before a test,
and it resets and releases the domain afterwards, through two four-phase handshakes with the
domain. ``dom_iso_req`` and ``dom_rst_req`` are registered. ``dom_iso_ack`` and ``dom_rst_ack``
are asynchronous and pass through ``jlb_sync2``, so every acknowledge is seen two cycles after it
changes. A request line rises only while its acknowledge is seen low, so a late acknowledge of an
earlier handshake is never taken for a new one.

In a session the steps are as follows:

1. Isolation. ``dom_iso_req`` rises and the controller waits for ``dom_iso_ack``.
2. Reset. When the endpoint asks for the restore, ``dom_rst_req`` rises and the controller waits
   for ``dom_rst_ack``. ``dom_rst_req`` then falls and the controller waits for ``dom_rst_ack``
   to fall, which completes the reset.
3. Release. ``dom_iso_req`` falls and the controller waits for ``dom_iso_ack`` to fall. The
   domain is then back in function.

``dom_iso_req`` falls only in step 3, after a completed reset. ``iso_seq_force_clk`` is high
during steps 2 and 3 so that the sequencer holds ``dom_clk_en`` high while the domain is reset
and released.

A new isolation starts when ``ep_iso_isolate_req`` is high and ``ep_iso_restore_req`` is low
while the domain is in function. A restore request that arrives while isolation is still being
waited for is kept, and the reset follows the isolation acknowledge. The status outputs are
registered and follow the state by one cycle.

Isolation Ports
---------------

The ports of ``jlb_iso`` are listed below.

.. list-table:: jlb_iso ports
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - Controller clock
   * - ``por_n``
     - in
     - Power-on reset, asynchronous. The only reset of the isolation state.
   * - ``rst_n``
     - in
     - Controller reset (synchronized release)
   * - ``dom_pwr_on``
     - in
     - Domain power, synchronized. Low holds the handshake logic in reset.
   * - ``ep_iso_timeout[15:0]``
     - in
     - Handshake timeout in units of 16 cycles, 0 disables it
   * - ``ep_iso_isolate_req``
     - in
     - Level. The session wants the domain isolated.
   * - ``ep_iso_restore_req``
     - in
     - Level. The session wants the domain reset and released. It is remembered until the
       domain is back in function.
   * - ``iso_ep_isolated``
     - out
     - Isolation acknowledged or timed out, held through the reset step
   * - ``iso_ep_restored``
     - out
     - The restore has ended, in function or with an error
   * - ``iso_ep_error``
     - out
     - A handshake timed out (`Handshake Timeouts`_)
   * - ``iso_ep_in_function``
     - out
     - The domain is released and ``dom_iso_ack`` is seen low
   * - ``iso_seq_force_clk``
     - out
     - Reset or release in progress, ``dom_clk_en`` must be high
   * - ``dom_iso_req``, ``dom_rst_req``
     - out
     - Requests to the domain, registered
   * - ``dom_iso_ack``, ``dom_rst_ack``
     - in
     - Acknowledges from the domain, asynchronous

Controller States
-----------------

The controller states are listed below. A state that waits for the domain has a timeout.

.. list-table:: Controller states
   :header-rows: 1
   :widths: 16 12 12 60

   * - State
     - iso_req
     - rst_req
     - Left when
   * - ``FUNC``
     - 0
     - 0
     - An isolation is requested and ``dom_iso_ack`` is low
   * - ``ISO_WAIT``
     - 1
     - 0
     - ``dom_iso_ack`` is high (to ``ISOLATED``), or timeout (to ``ISO_LATE``)
   * - ``ISO_LATE``
     - 1
     - 0
     - ``dom_iso_ack`` is high (to ``ISOLATED``), no timeout
   * - ``ISOLATED``
     - 1
     - 0
     - A restore is requested or pending (to ``RST_START``)
   * - ``RST_START``
     - 1
     - 0
     - ``dom_rst_ack`` is low, or timeout (to ``RST_FAIL``)
   * - ``RST_ASSERT``
     - 1
     - 1
     - ``dom_rst_ack`` is high, or timeout (to ``RST_FAIL``)
   * - ``RST_RELEASE``
     - 1
     - 0
     - ``dom_rst_ack`` is low (reset complete), or timeout (to ``RST_FAIL``)
   * - ``REL_WAIT``
     - 0
     - 0
     - ``dom_iso_ack`` is low (to ``FUNC``), or timeout (to ``REL_LATE``)
   * - ``REL_LATE``
     - 0
     - 0
     - ``dom_iso_ack`` is low (to ``FUNC``), no timeout
   * - ``RST_FAIL``
     - 1
     - 0
     - Only by a controller reset or power-down

``BOOT`` is the state after a controller reset. It goes to ``ISO_WAIT`` with a restore pending
when the domain is isolated, to ``REL_WAIT`` when ``dom_iso_ack`` is still high, and to ``FUNC``
otherwise.

Handshake Timeouts
------------------

Every waiting state restarts a timer on entry. The timer counts 16-cycle units and expires when
the count equals ``ep_iso_timeout``, so a timeout of T is taken 16T + 1 cycles after the state
was entered. An acknowledge that changes less than two cycles before that point is seen too
late. A value of 0 disables every timeout, and a domain that never answers then keeps the
controller waiting.

A timeout raises ``iso_ep_error``, which stays high until the domain is back in function and the
endpoint has lowered both requests, or until a controller reset. The actions taken are listed
below.

.. list-table:: Timeout actions
   :header-rows: 1
   :widths: 22 78

   * - Handshake
     - Action
   * - Isolation
     - ``dom_iso_req`` stays high and ``iso_ep_isolated`` is raised with the error. The reset
       starts only once ``dom_iso_ack`` is seen high, because a domain that has not acknowledged
       isolation must not be reset. Reset and release then run as usual.
   * - Reset
     - ``dom_rst_req`` falls and the domain stays isolated in ``RST_FAIL``. ``iso_ep_restored``
       is raised with the error and ``iso_ep_in_function`` stays low. Only a controller reset or
       a power cycle of the domain starts another reset.
   * - Release
     - The controller keeps waiting for ``dom_iso_ack`` to fall. ``iso_ep_restored`` is raised
       with the error, and ``iso_ep_in_function`` rises when the acknowledge falls.

Isolation Resets
----------------

The isolation state survives the controller reset and a power-down of the domain, so a domain
that was isolated stays isolated until it has been reset. The table below shows what each reset
clears.

.. list-table:: State cleared by each reset
   :header-rows: 1
   :widths: 34 22 22 22

   * - State
     - ``por_n``
     - ``rst_n``
     - ``dom_pwr_on`` low
   * - ``dom_iso_req``
     - cleared
     - kept
     - kept
   * - State machine, timer, ``dom_rst_req``, error, status outputs
     - cleared
     - cleared
     - cleared
   * - Acknowledge synchronizers
     - cleared
     - kept
     - kept

``rst_n`` and ``dom_pwr_on`` reach the handshake logic only through synchronizers, so both their
assertion and their release act on ``clk`` edges. Edges are counted from the change at the pin
(`Resets`_). The assertion of ``rst_n`` enters the isolation unit's two-flop run synchronizer at
once, through the controller reset. ``dom_pwr_on`` first passes the domain's two-flop power
synchronizer, so each of its effects comes two edges later than for ``rst_n``. ``dom_iso_req``
takes its last update one edge before the state machine makes its last step, and its update enable,
a register, stays low from then until the state machine has restarted. An update under way when
``rst_n`` falls or the power goes down is therefore either completed or not made, and
``dom_iso_req`` is never corrupted. The endpoint, whose requests and timeout the controller reads,
takes the cluster reset on ``clk`` edges. Its outputs have their reset values from one edge before
the last update of ``dom_iso_req``, so the last update sees both requests low and can only complete
a release. The table below gives the edges at the block's pins.

.. list-table:: Edges after an assertion at the pins
   :header-rows: 1
   :widths: 60 20 20

   * - Event
     - ``rst_n`` falls
     - ``dom_pwr_on`` falls
   * - Endpoint outputs at their reset values
     - from 2
     - from 4
   * - Last edge that can update ``dom_iso_req``
     - 3
     - 5
   * - Last step of the state machine
     - 4
     - 6
   * - State machine, timer, ``dom_rst_req``, error and status outputs cleared
     - 5
     - 7

``dom_rep_update``, which sets the repair-loaded flag, also changes only on ``clk`` edges.
``por_n`` clears everything asynchronously.

When ``rst_n`` is released or ``dom_pwr_on`` rises while ``dom_iso_req`` is high, the controller
runs the recovery without any endpoint request. It waits for ``dom_iso_ack``, because a domain that
has just been powered up acknowledges isolation again, then resets and releases the domain with the
timeout that the endpoint gives after its own reset. A controller reset during the reset handshake
drops ``dom_rst_req``. The recovery then waits for ``dom_rst_ack`` to fall and runs a complete
reset handshake again. A release passes the domain's power synchronizer, the domain's two-flop
cluster reset, the run synchronizer and two registers. The release of ``rst_n`` first passes the
two-flop controller reset synchronizer, whose output holds the power synchronizer cleared until
then. The handshake logic therefore runs from the later of the ninth ``clk`` edge after the rise of
``dom_pwr_on`` and the eleventh after the release of ``rst_n``, and an isolation request made
before then is served once it runs.

In-Run Test Time
----------------

A timer-triggered program that tests one domain releases that domain ``T`` cycles after the
timer expiry, with ``T = T_start + T_iso + T_scan + T_drain + 2 x T_edge``. The terms are listed
below. ``a_iso`` is the time from the rise of ``dom_iso_req`` to the rise of ``dom_iso_ack`` at
the pins, and ``a_rst`` the time from a change of ``dom_rst_req`` to the matching change of
``dom_rst_ack``.

.. list-table:: Terms of the in-run test time
   :header-rows: 1
   :widths: 16 44 40

   * - Term
     - Cycles
     - From and to
   * - ``T_start``
     - At least ``2 x (A + 8) + 36 + d``, where ``A`` is the memory latency of a burst and ``d``
       the domain
     - Expiry to the rise of ``dom_iso_req``
   * - ``T_iso``
     - ``a_iso + 6`` or ``a_iso + 7``
     - Rise of ``dom_iso_req`` to the first cycle with ``dom_clk_en`` low
   * - ``T_scan``
     - LOC: ``max(S, 1) + (P + 1) x L x D + P x (2 + 2S) + S``. LOS:
       ``max(S, 1) + (P + 1) x (L - 1) x D + P x (2 + S) + S + 1``. Both with no wait.
     - First cycle with ``dom_clk_en`` low to the first cycle with both enables back at their
       outside-test values
   * - ``T_drain``
     - 2 to 16, when the last golden entry is already in the endpoint
     - End of the scan to the rise of ``dom_rst_req``
   * - ``T_edge``
     - ``a_rst + 3``
     - Each of the two reset handshake edges, ending with the fall of ``dom_iso_req``

``T_iso`` is the synchronizer (2), the controller state (1), the status register (1), the
endpoint start (0 or 1) and the sequencer lead-in start (2). ``T_edge`` is the synchronizer (2)
and the controller state (1). ``T_start`` covers the descriptor and mask reads in series and the
35 ring words of the mask write, the two preloads and START, plus the hops to node ``d``. No
cycle count is given for program start and admission, so ``T_start`` has only a lower bound. A
periodic test must release its domain within one timer period, so ``T`` must be at most
``TIMER_PERIOD x 1024``. At L = 32, D = 1, S = 1 and P = 64, ``T_scan`` is 2,338 cycles in LOC
and 2,210 in LOS. With ``a_iso`` = 3, ``a_rst`` = 5 on domain 0, a memory latency of 8 cycles and
``TIMER_PERIOD`` 4, ``T`` lies between 2,433 and 4,096 cycles in LOC and between 2,305 and 4,096
in LOS.

Scheduler
=========

Scheduler Structure
-------------------

The scheduler ``jlb_sched`` reads a test program from memory over a read-only AXI4 manager, admits
its sessions in program order under the power budget, and runs each admitted session on its domain
endpoint through the domain's request channel of the ring host. A group session sends its setup and
tables once, on the group channel, to every member. It reports one verdict per session to the fault
collector and to the register block, and a program status at the end of every program. It contains
the following blocks:

* ``jlb_sched_prog`` takes the triggers, runs the program sequence and the program abort, and
  produces the program status;
* ``jlb_sched_admit`` fetches descriptors, queues up to two of them, and admits or skips the
  head;
* ``jlb_sched_fetch`` is the AXI4 read manager with its burst tag FIFO;
* ``jlb_sched_ctx`` is the session context of one domain and is instantiated four times. Its
  ``jlb_sched_ctx_fetch`` plans the table reads and holds the seed, golden and mask queues, and
  its ``jlb_sched_ctx_pkt`` forms the request beats;
* ``jlb_sched_group`` is the group context of `Broadcast to Identical Domains`_ and drives the
  group channel;
* ``jlb_sched_pair`` holds a seed push back for its golden (`Credits`_), and
  ``jlb_sched_beat_tx`` holds the beats of one request and hands them to the channel one per
  cycle, each once in every session context and once in the group context.

The read port flops (ARVALID, ARADDR, ARLEN and RREADY) and the count of outstanding read beats
are reset by ``por_n`` alone. Every other register takes the controller reset through the
scheduler's two-flop synchronizer, cleared by ``por_n``, except the report and fail log
registers, which take it at once. The triggers ``key_on``, ``key_off`` and ``abort_req``
must be synchronized to ``clk`` outside the scheduler. The scheduler has no reseed stall count,
because it sees the seed credits but not the endpoint's stalls.

Scheduler Ports
---------------

The AXI4 ports are those of ``jlb_top``. The channel ports are the domain channels 0 to 3 of the
ring host, and the group channel ports are given in `Group Channel Ports`_. The remaining ports are
listed below. Types are those of ``jlb_pkg`` and ``jlb_sched_pkg``.

.. list-table:: Scheduler ports
   :header-rows: 1
   :widths: 30 6 18 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ScanEnOneCycle``
     - parameter
     - ``logic [3:0]``
     - Scan enable property per domain (`Scan Enable Timing`_), default ``4'hF``.
   * - ``chan_host_req_valid``, ``chan_host_req_last``, ``chan_host_req_data``
     - out
     - 4, 4, 4 x 32
     - Request beats of channels 0 to 3. Beat 0 is a ``chan_cmd_t``, payload beats follow.
       Outputs are registered.
   * - ``host_chan_req_ready``
     - in
     - 4
     - Beat accepted.
   * - ``host_chan_cpl_valid``, ``host_chan_cpl``
     - in
     - 4, 4 x ``chan_cpl_t``
     - One completion per request, in request order per channel.
   * - ``host_sched_status_valid``, ``host_sched_status``
     - in
     - 4, 4 x ``status_word_t``
     - Status word of every good STATUS of a domain.
   * - ``host_sched_idle``
     - in
     - 4
     - Nothing outstanding, being sent or offered to the domain (`Status, Power and Safety
       Test`_).
   * - ``sched_ep_abort``
     - out
     - 4
     - Abort line of each endpoint, registered.
   * - ``ep_sched_idle``
     - in
     - 4
     - Endpoint has no active session. Must be high while the cluster is held in reset.
   * - ``dom_pwr_on``
     - in
     - 4
     - Domain power, synchronized.
   * - ``key_on``, ``key_off``, ``abort_req``
     - in
     - 1 each
     - Triggers, synchronized levels.
   * - ``por_n``
     - in
     - 1
     - Power-on reset. The only reset of the count of outstanding read beats.
   * - ``regs_sched_cfg``
     - in
     - ``sched_cfg_t``
     - Trigger enables, program bases, budget, timer period, handshake and status timeouts.
   * - ``regs_sched_sw_start_p``, ``regs_sched_sw_abort_p``
     - in
     - 1 each
     - Software start and abort pulses from ``CTRL``.
   * - ``sched_regs_state``
     - out
     - ``sched_state_t``
     - Busy, aborting, fetch ready and the trigger of the current or last program.
   * - ``sched_regs_start_refused_p``, ``sched_regs_overrun_p``
     - out
     - 1 each
     - A software start was refused. A timer trigger found a program running.
   * - ``sched_regs_prog_end_p``, ``sched_regs_prog_result``, ``sched_regs_prog_alarm_p``
     - out
     - 1, ``prog_result_e``, 1
     - Program end pulse with its result and alarm.
   * - ``sched_regs_verdict_p``, ``sched_regs_verdict_domain``, ``sched_regs_verdict``
     - out
     - 1, 2, ``verdict_e``
     - Session report, the same cycle as the fault collector event.
   * - ``sched_regs_group_status``
     - out
     - ``group_status_t``
     - State of the group context for ``GROUP_STATUS``.
   * - ``sched_regs_fail_valid_p``, ``sched_regs_fail``
     - out
     - 1, ``fail_log_entry_t``
     - One fail FIFO entry drained from an endpoint.
   * - ``sched_regs_axi_error_p``, ``sched_regs_axi_stray_p``
     - out
     - 1 each
     - A read beat with an error response. A beat with no burst outstanding.
   * - ``sched_regs_launch_skip_p``
     - out
     - 1
     - A descriptor was skipped by the launch rule, one pulse per descriptor.
   * - ``fc_event_valid``, ``fc_event_domain``, ``fc_event_verdict``
     - out
     - 1, 2, 3
     - Fault collector event, one cycle per session, registered.

Test Program
------------

Descriptor
~~~~~~~~~~

A program is a list of 64-byte descriptors at consecutive addresses, ended by the first
descriptor with the last flag. Memory is little-endian. The byte layout is given below. Reserved
fields should be zero and are ignored.

.. list-table:: Descriptor layout
   :header-rows: 1
   :widths: 12 12 20 56

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 0
     - 1:0
     - domain
     - Domain 0 to 3. Ignored in a group descriptor.
   * - 0
     - 6:2
     - reserved
     -
   * - 0
     - 7
     - last
     - Last descriptor of the program.
   * - 1
     - 7:0
     - weight
     - Power weight, 0 to 255.
   * - 2 to 3
     - 15:0
     - pattern count P
     - 1 to 65535.
   * - 4
     - 7:0
     - chain length L - 1
     - 0 to 255.
   * - 5
     - 2:0
     - divider D - 1
     - 0 to 7.
   * - 5
     - 4:3
     - settle S
     - 0 to 2.
   * - 5
     - 5
     - window reset
     - 1 restarts the MISR at every window, 0 is cumulative.
   * - 5
     - 6
     - launch mode
     - 0 LOC, 1 LOS (`Launch on Shift`_).
   * - 5
     - 7
     - chain capture
     - 1 records the failing chains of every failing window (`Failing-Chain Capture`_).
   * - 6
     - 7:0
     - reseed interval R
     - 1 to 255.
   * - 7
     - 3:0
     - member mask
     - Group members, bit ``d`` for domain ``d`` (`Group Descriptor`_).
   * - 7
     - 7:4
     - reserved
     -
   * - 8 to 9
     - 15:0
     - window length W
     - 1 to 65535.
   * - 10 to 15
     -
     - reserved
     -
   * - 16 to 19
     - 31:0
     - seed table address
     - Bits 3:0 are ignored.
   * - 24 to 27
     - 31:0
     - golden table address
     - Bits 2:0 are ignored.
   * - 32 to 35
     - 31:0
     - static mask address
     - Bits 5:0 are ignored.
   * - 40 to 43
     - 31:0
     - chain table address
     - Bits 5:0 are ignored (`Chain Table`_).
   * - 20 to 23, 28 to 31, 36 to 39, 44 to 63
     -
     - reserved
     -

Bytes 0 to 7 form ``desc_word0_t``, in which the launch mode is bit 46 (``launch_shift``) and the
chain capture bit is bit 47 (``chain_capture``). A
descriptor with P, W or R equal to zero, or one that breaks the launch rule, is skipped with ERROR
(`Admission`_). Program base addresses are 64-byte aligned (bits 5:0 are ignored).

Tables
~~~~~~

The seed table holds ``ceil(P/R)`` entries of 16 bytes (PRPG seed in bytes 0 to 7, mask seed in
bytes 8 to 11, bytes 12 to 15 unused). The golden table holds ``ceil(P/W)`` entries of 8 bytes.
The static mask is 64 bytes, bit c being chain c, 1 meaning masked. The chain table is given in
`Chain Table`_. The scheduler reads exactly these bytes, the chain table entry of every fail entry
that it drains with the chain flag (in a group session, once for each member that drains one),
and the descriptors up to the last one. It reads no other address, unless a session or
program ends early, when it reads less.

Program Flow
------------

Triggers
~~~~~~~~

A program is started by one of four triggers, each with its own enable bit in ``TRIG_EN`` and
its own base register. The triggers are listed below.

.. list-table:: Triggers
   :header-rows: 1
   :widths: 20 25 55

   * - Trigger
     - Base register
     - Event
   * - Software
     - ``BASE_SW``
     - Write of 1 to ``CTRL.SW_START``.
   * - Key-on
     - ``BASE_KEY_ON``
     - Rising edge of ``key_on``.
   * - Key-off
     - ``BASE_KEY_OFF``
     - Rising edge of ``key_off``.
   * - Timer
     - ``BASE_TIMER``
     - Every ``TIMER_PERIOD`` x 1024 cycles while the timer is enabled and the period is not
       zero. The timer counts from the moment it is enabled and runs while programs run.

A trigger starts a program only when no program runs and ``abort_req`` is low. When several
triggers arrive in one cycle, key-on is taken first, then key-off, the timer and the software
start. The base register is sampled when the program starts.

The timer is enabled at the end of the APB access phase of the ``TRIG_EN`` write that sets
``TRIG_EN.TIMER`` while ``TIMER_PERIOD`` is not zero. Expiry k (k = 1, 2, and so on) falls
k x ``TIMER_PERIOD`` x 1024 cycles later, whether or not a program ran in between. With no
program running, no abort line up and no read beat owed from before a reset, the first descriptor
read of a triggered program is accepted on the AXI read address channel within 16 cycles of the
trigger.

Program States
~~~~~~~~~~~~~~

A program passes through the following states.

.. list-table:: Program states
   :header-rows: 1
   :widths: 15 85

   * - State
     - Action
   * - IDLE
     - Waits for a trigger. ``STATUS.BUSY`` is low only in this state.
   * - CLEAN
     - Raises the abort line of every domain whose endpoint is not idle or whose channel has
       requests outstanding, and lowers each line when both are idle. Waits for every line to
       fall and for the beats of reads accepted before reset to drain (`Memory Reads after rst_n`_).
   * - RUN
     - Fetches descriptors and admits or skips them in order. Leaves when the descriptor with
       the last flag has been admitted or skipped, or when a descriptor with a read error
       reaches the head of the queue.
   * - DRAIN
     - Admits nothing more and waits until every session of the program has been reported and
       no descriptor read is outstanding.
   * - ABORT
     - Entered from CLEAN, RUN or DRAIN on an abort (`Program Abort`_).
   * - END
     - Reports the program status for one cycle, then returns to IDLE, or to CLEAN for a
       pending key-on program.

The program status is given in ``STATUS.PROG_RESULT`` with the values below.

.. list-table:: Program results
   :header-rows: 1
   :widths: 10 20 70

   * - Value
     - Name
     - Condition
   * - 0
     - NONE
     - No program has ended since reset.
   * - 1
     - PASS
     - Every descriptor up to the last one was read, and every session passed.
   * - 2
     - FAIL
     - Every descriptor up to the last one was read, and at least one session did not pass
       (FAIL, ABORT, ERROR or NOT_RUN).
   * - 3
     - ABORTED
     - The program was aborted.
   * - 4
     - DESC_ERROR
     - A descriptor read returned an error response.

At program end the ``PROG_END`` interrupt is set. A result other than PASS also sets
``ALARM_STATUS.PROGRAM``, which raises ``fc_alarm``. A program that ends before its last
descriptor has been read and its sessions completed (ABORTED, DESC_ERROR) therefore always raises
the alarm.

Memory Reads
------------

Read Requests
~~~~~~~~~~~~~

The manager issues INCR bursts of 8-byte beats with ARID 0, ARSIZE 3, ARLOCK 0, ARCACHE 0b0010,
ARPROT 0b010 and ARQOS 0. Its requests are listed below.

.. list-table:: Read requests
   :header-rows: 1
   :widths: 20 20 60

   * - Request
     - Beats
     - Rule
   * - Descriptor
     - 8
     - One at a time. The next descriptor is read only after the previous one has arrived
       without the last flag and without error, and while fewer than two wait in the queue.
   * - Static mask
     - 8
     - Once per session, at admission.
   * - Seeds
     - 2 per entry, up to 8
     - Up to 4 entries, when the queue has room for 4 and 4 entries remain to be read, or all
       remaining entries are known.
   * - Goldens
     - 1 per entry, up to 4
     - As for seeds.
   * - Chain table entry
     - 8
     - One per fail entry drained with the chain flag (`Chain Drain`_). A context's seed and
       golden requests go ahead of it.

A burst is shortened so that it ends at a 4 KB boundary. Program table bursts are at most 8 beats
(ARLEN at most 7), the repair entry is one 16-beat burst (`Repair Requests`_), and no burst crosses
4 KB. Requesters are served round-robin. At most 16 bursts are outstanding, counted from the
address handshake to the last beat. ARVALID is registered and held with stable fields until
ARREADY.

The count of table entries is found without a divider. A cursor starts at pattern 0 and advances
by R (or W) per cycle, at most four entries ahead of the reads, until it reaches P. Each step is
one entry, so exactly ``ceil(P/R)`` seeds and ``ceil(P/W)`` goldens are read.

Read Data
~~~~~~~~~

RREADY is registered and changes only on a rising edge of ``clk``. It is high whenever the
controller runs and whenever a read beat is owed, so the queues are sized by reservation and a
burst is requested only when its entries fit. Its behaviour around ``rst_n`` is given in
`Memory Reads after rst_n`_. A tag FIFO of 16 entries holds the requester,
the kind and the length of every outstanding burst, and routes each beat by counting beats
against the head entry. RID and RLAST are not used. A beat that arrives when no burst is
outstanding is discarded and counted in ``AXI_ERRORS.STRAY``.

A beat with RRESP SLVERR or DECERR is counted in ``AXI_ERRORS.ERROR``. On a seed, golden or mask
beat it ends the session that needed the data with ERROR through the `Session Abort Path`_. On a
chain table beat it ends nothing and changes no verdict (`Chain Drain`_). On a descriptor beat
the descriptor is marked bad, no further descriptor is read, and the program ends with
DESC_ERROR once the bad descriptor reaches the head of the queue and the sessions admitted before
it have been reported.

Data Left Over
~~~~~~~~~~~~~~

Beats of a burst whose session has ended early (abort, error) are still received and are
discarded. Each context counts its own bursts outstanding and does not return to idle until that
count is zero, so its domain is not admitted again and its queues are not reused before the old
data has drained. Descriptor beats are handled the same way for the program.

Memory Reads after rst_n
~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` resets the manager while the memory keeps running, so the read port is kept out of
the controller reset. ARVALID with its address fields, RREADY and the count of outstanding read
beats are reset by ``por_n`` only. Every scheduler register that feeds them takes the controller
reset through the scheduler's two-flop synchronizer, so their inputs change only on rising edges
of ``clk``, also when ``rst_n`` asserts. ARVALID and RREADY therefore change only on rising
edges of ``clk``, and the memory and the count see the same transfers. The count rises by
ARLEN + 1 at every address handshake and falls by one at every read data handshake, also while
``rst_n`` is low. It is 9 bits wide, enough for 16 bursts of 16 beats.

Edges are counted from the assertion of ``rst_n`` (`Resets`_).

The scheduler keeps running until its own reset asserts after edge 2. An address that is
presented when ``rst_n`` is asserted stays presented with unchanged fields until ARREADY, as
AXI requires, and a read that the scheduler selects before its reset asserts is presented at
edge 1 or 2. Every such read is counted. From edge 3 no new read address is presented. RREADY
stays high while any beat is owed or an address is presented, so every beat owed at the
assertion, and every beat of these reads, is accepted and discarded during the reset. The read
port during ``rst_n`` is given below.

.. list-table:: Read port during rst_n
   :header-rows: 1
   :widths: 24 76

   * - Signal
     - Behaviour
   * - ``axi_arvalid``
     - At edges 1 and 2 it can rise, or stay high after a handshake, for a read that the
       scheduler selected before its reset asserted. From edge 3 it falls at the ARREADY
       handshake of the address shown, or stays low if none is shown, and no new address is
       presented.
   * - ``axi_araddr``, ``axi_arlen``
     - Unchanged while ``axi_arvalid`` is high.
   * - ``axi_rready``
     - High at edges 1 and 2. Falls at the first edge from edge 3 on at which the count, as
       registered before that edge, is zero and ``axi_arvalid`` is low. It may therefore stay
       high for one edge after the last owed beat, and a beat taken then is a stray beat and is
       discarded.

After the release of ``rst_n``, RREADY rises on the third rising edge of ``clk`` after the
release, if it has fallen (two edges of the synchronizer, then the registered RREADY). Every
beat is discarded, and no read is issued, until the count has been seen at zero with ARVALID
low. The first read can be issued in the cycle after that. ``STATUS.FETCH_READY`` is set one
cycle after the count is seen at zero, and a program triggered earlier waits in CLEAN. There is
no time limit, so the memory may pause for any time inside a burst.

A beat that arrives while the count is zero belongs to no read and is discarded. It is counted
in ``AXI_ERRORS.STRAY`` only when the manager has already drained, and the beats discarded in
the drain itself are not counted in ``AXI_ERRORS``.

The requesters and the selection of a new read are reset through the scheduler's
synchronizer, so a read that is being selected when ``rst_n`` asserts is presented with the
fields it was selected with. It is counted and drained like any other, and its data is
discarded.

``por_n`` clears the count and the port flops, ARVALID included. Reads still outstanding when
``por_n`` is asserted are forgotten. An address presented at the assertion is forgotten as well,
because the memory may still take it in the handshake that the cleared count never sees. The
system must therefore either reset the memory path together with ``por_n``, or assert ``por_n``
only while no read is outstanding and ``axi_arvalid`` is low. If beats of a forgotten read still
arrive after ``por_n``, those that arrive before the first read is issued are counted as stray
beats and discarded. Those that arrive later are taken as data of the new reads, and the program
that uses them is corrupted.

Admission
---------

The head descriptor is examined when the program is in RUN, no skipped-descriptor report is
waiting, and at least 3 cycles have passed since the last admission (so the registered weight
sum includes it). The checks are made in the order below.

.. list-table:: Admission of the head descriptor
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - Read error
     - The program leaves RUN (`Program States`_).
   * - P, W or R is zero, weight > ``BUDGET``, or the launch rule is broken
     - Skipped, reported ERROR.
   * - ``dom_pwr_on`` of the domain low
     - Skipped, reported NOT_RUN.
   * - Context idle, ``ep_sched_idle`` and ``host_sched_idle`` high, and held weight + weight
       <= ``BUDGET``
     - Admitted with the next tag.
   * - Otherwise
     - Waits. Later descriptors wait behind it.

A group descriptor at the head is handled by `Group Admission`_ instead.

A LOGIC descriptor breaks the launch rule when its session would break the rule of `Scan Enable
Timing`_ on its domain, and a MEMORY descriptor breaks it when its launch mode bit is set. A
MEMORY descriptor with its chain capture bit set is handled as one that breaks the launch rule, so
it is skipped with ERROR at the same point of the checks and counted in ``LAUNCH_SKIPS``, once
when both bits are set. A descriptor of kind 2 or 3 is skipped with ERROR for its kind (`Memory
Descriptor`_) and never counts as breaking the launch rule. The check comes before the power check
and the wait for the budget, so such a descriptor never waits and blocks nothing.
``sched_regs_launch_skip_p`` pulses once for every skipped descriptor that breaks the launch rule,
also when another check of its row fails, and ``LAUNCH_SKIPS`` counts the pulses.

A session holds its weight from admission until a tagged status word shows ENDED, or, on the
abort path, until the endpoint and the channel are idle. ``BUDGET`` is read at every admission,
and lowering it never stops a running session. Tags run from 1 to 255 and wrap to 1, one per
admission over all domains, so 0 (the endpoint reset value) is never used. The count starts at 1
after the controller reset and runs on across programs.

Session Context
---------------

Setup
~~~~~

An admitted session sends the requests below in order. Each request is sent as soon as its data
is present, without waiting for the completion of the previous one, and the ring host keeps them
in order.

.. list-table:: Session setup
   :header-rows: 1
   :widths: 18 32 50

   * - Step
     - Request
     - Condition
   * - Configuration
     - WRITE 3 words at ``EP_CFG0``
     - At admission. ``EP_CFG0`` carries the descriptor's launch mode in ``launch_shift`` and
       its chain capture bit in ``chain_capture``, and ``EP_CFG2`` carries ``HS_TIMEOUT`` as
       sampled at admission.
   * - Mask
     - WRITE 16 words at ``EP_MASK0``
     - All 8 mask beats received.
   * - Preload
     - WRITE 5 words at ``EP_SEED_LO`` (seed and golden), 3 words at ``EP_SEED_LO`` (seed), or 2
       words at ``EP_GOLDEN_LO`` (golden)
     - Until 2 seeds or all seeds, and 2 goldens or all goldens, have been pushed.
   * - Start
     - WRITE 1 word at ``EP_CTRL`` with the tag and START
     - Preload done, and no other domain has its configuration or mask write still to send.

The START of a session is held while any other domain is in its configuration or mask step. The
mask WRITE is 18 ring words, so a seed push of a domain that has started could otherwise wait
behind three of them in the round-robin of the host and miss its two patterns of slack.

Credits
~~~~~~~

After START the context keeps both endpoint buffers full. The entries in a buffer are taken as
``(sent - used) mod 16``, where ``sent`` counts the pushes of the session including the preload,
and ``used`` is ``seeds_used_low`` or ``goldens_used_low`` of the latest status word with the
session tag (zero until the first one). A push is sent while this is below the buffer depth of 2
and an entry is queued. A 5-word WRITE is used when both a seed and a golden can be pushed.
Pushes take precedence over status polls and fail drain requests.

A seed credit can arrive in a STATUS that leaves before the compare of the same pattern boundary
has freed the golden entry. The seed push is then held for up to 20 cycles (parameter
``GoldenWaitCycles``), so that both entries go out in one 5-word WRITE, when all of the
following hold:

* the session has at least 32 shift cycles per reseed interval (L x D x R);
* a seed can be pushed, the golden buffer is full and goldens remain to be sent;
* the next golden covers a window that ends no later than the pattern of the next seed.

The seed is sent alone when the hold runs out, and nothing else is sent during the hold. The
comparison uses two running sums, the first pattern of the next seed (advanced by R per seed)
and the pattern after the last one of the next golden's window (advanced by W per golden). The
hold covers the 15-cycle limit of the endpoint's STATUS hold and the transfer of the next
STATUS. In normal operation it starts only on a seed credit that came ahead of the boundary
STATUS, so the seed leaves at most a few cycles later than it would have with that STATUS alone,
and the reseed slack of two patterns is kept. Shorter intervals leave no room for the hold, and
their seeds are never held.

Status
~~~~~~

Only status words whose tag equals the session tag are used, from the completion of the START write
on. The STATUS that acknowledges START arrives a few cycles before that completion and can be the
only one to report the first seeds consumed, so the newest status word of the domain is taken again
with the completion. That word and every later one left the endpoint after START was applied, so a
word from before START is never taken even if its tag repeats. Each of them restarts the status
timer and updates the used counts and the fail count. A word with the session tag that arrives
after START was sent, before its completion, also restarts the timer. A tagged word in state ENDED
gives the verdict (PASS, FAIL, ABORT or ERROR, any other value being taken as ERROR) and releases
the weight.

While the session waits for ENDED and no tagged word has arrived for ``STATUS_TIMEOUT`` cycles,
the context sends a READ of 1 word at ``EP_STATUS``. Its completion is handled as a status word.
The timer restarts with each poll, and only one poll is outstanding at a time.

Fail Drain
~~~~~~~~~~

When a tagged status word shows a fail count other than zero, the context reads 4 words at
``EP_FAIL_HEAD0``. A valid entry is pushed to the fail log in the register block and then removed
by a WRITE of its index to ``EP_FAIL_REMOVE``. The context reads again while the count returned
with the entry was above 1, and otherwise waits for the next tagged status word. After ENDED the
context drains the remaining entries before it reports. A READ that returns no valid entry ends
the drain. A valid entry with the chain flag (``EP_FAIL_HEAD0[28]``) is completed as given in
`Chain Drain`_ before it is pushed and removed.

A session ends with one report (`Reporting`_). The context then waits until its bursts, its
requests and its completions are all done before it returns to idle.

Aborts
------

Program Abort
~~~~~~~~~~~~~

``abort_req`` high, a write of 1 to ``CTRL.SW_ABORT``, or a key-on rising edge during a key-off
program aborts a program in CLEAN, RUN or DRAIN. The scheduler then stops reading descriptors,
drops the queued descriptors without a report, and moves every active session to the abort path
with verdict ABORT. A session whose tagged ENDED has already been seen keeps its verdict and
stops its fail drain. The program ends with ABORTED when every session of the program has been
reported, no descriptor read is outstanding and every clean-up abort line has fallen.
``abort_req`` is a level, and while it is high no program starts. While no program runs, an abort
ends only the sessions that the scheduler did not admit (`Abort while No Program Runs`_).

Session Abort Path
~~~~~~~~~~~~~~~~~~

A session leaves for the abort path on a program abort, and with verdict ERROR on any of the
following before its tagged ENDED: a completion with ``link_error`` or a response code other than
OK, a read error on its seed, golden or mask data, or ``dom_pwr_on`` low. On the abort path the
context finishes the request beat sequence it has started, sends nothing more, and raises
``sched_ep_abort`` of its domain. The line falls in the cycle after ``host_sched_idle`` and
``ep_sched_idle`` are both high and every completion has arrived. The weight is then released and
the session reported with ABORT or ERROR. A program abort and an error cause in the same cycle
give ERROR. A session on the abort path is never reported PASS, whatever the endpoint reports. The causes that end a group member on this path are given in
`Group Context`_.

Reporting
---------

Every admitted or skipped session gives exactly one report: a one-cycle ``fc_event_valid`` with the
domain and the verdict, and the same values on ``sched_regs_verdict_*``, which update the domain's
``VERDICT`` register. Reports of several sessions in one cycle are served one per cycle in the order
domain 0 to 3, then skipped descriptors. A group session, admitted or skipped, gives one report for
each member. Fail FIFO entries of several domains in one cycle are passed on one per cycle in the
same order.

Registers
=========

APB Behaviour
-------------

The register block ``jlb_regs`` is an APB4 target with a 32-bit data bus and a 12-bit address.
It holds the configuration of the scheduler and the ring host, the program status, the session
verdicts, error counters, the fail log, the interrupt and alarm status, and the parity of every
writable register. It drives ``irq`` and ``fc_alarm``. All of it is reset by the controller
reset, which ``rst_n`` and ``por_n`` assert. Software
finds the offsets and fields below in the register header ``sw/jlb_regs.h``.

``apb_pready`` is low while the block is in reset. It rises at the third rising ``clk`` edge after
``rst_n`` and ``por_n`` are both high (the controller reset synchronizer and one register), so an
access whose setup phase falls in the first cycles after the release waits up to two cycles, and
every later transfer completes with no wait state. Read data and ``apb_pslverr`` are registered in
the setup phase and presented in the access phase, so a read returns the value held in the setup
cycle. An access whose setup phase falls into reset waits in its access phase until
``apb_pready`` is high, with data registered at the edge that raises it. Writes take effect at the
end of the access phase. ``apb_pprot`` is accepted and not checked, and ``apb_paddr`` bits 1:0
are ignored. A write changes only the bytes whose ``apb_pstrb`` bit is set. ``apb_pslverr`` is set
for an address that is not in the map and for a write to a read-only register, and such a write
changes nothing. A read of a write-only register returns zero without error.

Register Block Ports
--------------------

The APB4 ports are those of ``jlb_top``. The scheduler ports are the counterparts of the
scheduler's ``regs_sched_*`` and ``sched_regs_*`` ports (`Scheduler Ports`_). The remaining
ports are listed below.

.. list-table:: Register block ports
   :header-rows: 1
   :widths: 30 6 16 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ScanEnOneCycle``
     - parameter
     - ``logic [3:0]``
     - Value of ``SCAN_EN_ONE_CYCLE``, default ``4'hF``.
   * - ``regs_host_cfg``
     - out
     - ``host_cfg_t``
     - Attempt limit, response timeout and CRC error injection of the ring host.
   * - ``host_regs_inject_done_p``
     - in
     - 1
     - The armed error has been injected. Clears ``INJECT.ARM``.
   * - ``host_regs_undeliverable_p``
     - in
     - 1
     - A packet returned undelivered.
   * - ``host_regs_link_error_p``
     - in
     - 4
     - Link error per domain.
   * - ``host_regs_power_fail_p``
     - in
     - 4
     - Request failed by a power loss, per domain. Counted in ``POWER_FAILS``.
   * - ``host_regs_group_link_error_p``
     - in
     - 1
     - The group window ran out of attempts. Counted in ``GROUP_LINK_ERRORS``.
   * - ``irq``
     - out
     - 1
     - Interrupt, registered.
   * - ``fc_alarm``
     - out
     - 1
     - Fault collector alarm, registered.

Register Map
------------

The registers are listed below. Offsets are in bytes. Access RW is read and write, RO read only,
WO write only (reads as zero). Bits not named read as zero and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 9 17 7 12 55

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4A4C5301
     - Block identifier.
   * - 0x004
     - CTRL
     - WO
     - 0
     - [0] SW_START, [1] SW_ABORT, [2] CLEAR_REFUSED. Each 1 gives one pulse.
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] ABORTING, [2] FETCH_READY (no read of the last controller run
       outstanding), [5:4] TRIGGER (0 software, 1 key-on,
       2 key-off, 3 timer) of the current or last program, [8] START_REFUSED (sticky, cleared
       by CTRL.CLEAR_REFUSED), [14:12] PROG_RESULT of the last program (`Program States`_).
   * - 0x00C
     - TRIG_EN
     - RW
     - 0
     - [0] SW, [1] KEY_ON, [2] KEY_OFF, [3] TIMER.
   * - 0x010
     - BASE_SW
     - RW
     - 0
     - [31:6] program base address of the software trigger.
   * - 0x014
     - BASE_KEY_ON
     - RW
     - 0
     - [31:6] program base address of key-on.
   * - 0x018
     - BASE_KEY_OFF
     - RW
     - 0
     - [31:6] program base address of key-off.
   * - 0x01C
     - BASE_TIMER
     - RW
     - 0
     - [31:6] program base address of the timer.
   * - 0x020
     - BUDGET
     - RW
     - 0x3FF
     - [9:0] power budget.
   * - 0x024
     - TIMER_PERIOD
     - RW
     - 0
     - [23:0] timer period in units of 1024 cycles. 0 stops the timer.
   * - 0x028
     - HS_TIMEOUT
     - RW
     - 0x100
     - [15:0] isolation and reset handshake timeout, written to each endpoint's ``EP_CFG2``.
   * - 0x02C
     - STATUS_TIMEOUT
     - RW
     - 0x1000
     - [15:0] cycles without a tagged status word before the status is read.
   * - 0x030
     - RESP_TIMEOUT
     - RW
     - 0x200
     - [15:0] ring host response timeout in cycles.
   * - 0x034
     - ATTEMPT_LIMIT
     - RW
     - 4
     - [3:0] ring host attempts per request.
   * - 0x038
     - INJECT
     - RW
     - 0
     - [0] ARM (cleared by the host when the error is injected), [7:4] OP (request opcode),
       [11:8] DST (destination node).
   * - 0x040 to 0x04C
     - VERDICT0 to VERDICT3
     - RO
     - 0
     - [2:0] last verdict of the domain (0 NONE, 1 PASS, 2 FAIL, 3 ABORT, 4 ERROR, 5 NOT_RUN),
       [31:16] sessions reported on the domain, wrapping.
   * - 0x050
     - OVERRUN
     - RO
     - 0
     - [15:0] timer overruns, saturating.
   * - 0x054
     - LINK_ERRORS
     - RO
     - 0
     - [8d+7:8d] link errors of domain d, saturating.
   * - 0x058
     - UNDELIVERABLE
     - RO
     - 0
     - [15:0] undeliverable packets, saturating.
   * - 0x05C
     - AXI_ERRORS
     - RO
     - 0
     - [15:0] ERROR read beats with an error response, [31:16] STRAY beats with no burst
       outstanding, both saturating.
   * - 0x060
     - FAIL_LOG0
     - RO
     - 0
     - [31] VALID, [30] OVERFLOW, [29] KIND (`Memory and Repair Registers`_), [28] CHAIN (the
       head entry's vector is in the chain log), [25:24] DOMAIN, [15:0] WINDOW index of the head
       entry.
   * - 0x064
     - FAIL_LOG1
     - RO
     - 0
     - [15:0] LAST_PATTERN of the window, [20:16] LEVEL (entries in the log).
   * - 0x068
     - FAIL_LOG2
     - RO
     - 0
     - [31:0] signature bits 31:0.
   * - 0x06C
     - FAIL_LOG3
     - RO
     - 0
     - [31:0] signature bits 63:32.
   * - 0x070
     - FAIL_POP
     - WO
     - 0
     - [0] POP removes the head entry, and its vector from the chain log when CHAIN is set.
   * - 0x080
     - INT_STATUS
     - RO
     - 0
     - [0] PROG_END, [1] PARITY, [2] START_REFUSED, [3] FAIL_LOG, [4] OVERRUN,
       [5] LINK_ERROR, [6] REPAIR_FAIL and [7] POWER_RETURN (`Memory and Repair Registers`_),
       [8] CHAIN_OVERFLOW.
   * - 0x084
     - INT_ENABLE
     - RW
     - 0
     - [8:0] one enable per INT_STATUS bit.
   * - 0x088
     - INT_CLEAR
     - WO
     - 0
     - [8:0] 1 clears the INT_STATUS bit.
   * - 0x090
     - ALARM_STATUS
     - RO
     - 0
     - [0] PROGRAM, [1] PARITY.
   * - 0x094
     - ALARM_CLEAR
     - WO
     - 0
     - [1:0] 1 clears the ALARM_STATUS bit.
   * - 0x0A0
     - PARITY_TEST
     - WO
     - 0
     - [3:0] REG, [5:4] BYTE, [8] FLIP. FLIP inverts the stored parity bit of the byte.
   * - 0x0A4
     - PARITY_STATUS
     - RO
     - 0
     - [12:0] one bit per protected register with a parity error.
   * - 0x0A8
     - AUTH_STATUS
     - RO
     - 0
     - [0] UNLOCKED, [1] LOCKOUT, [3:2] FAIL_COUNT of the external access unlock.
   * - 0x0B4
     - POWER_FAILS
     - RO
     - 0
     - [8d+7:8d] requests to domain d failed by a power loss, saturating. No interrupt, no
       parity.
   * - 0x0B8
     - SCAN_EN_ONE_CYCLE
     - RO
     - ``ScanEnOneCycle``
     - [3:0] bit d set when the scan enable of domain d settles in one ``clk`` period, the
       ``jlb_top`` parameter of `Scan Enable Timing`_. No parity.
   * - 0x0BC
     - LAUNCH_SKIPS
     - RO
     - 0
     - [15:0] descriptors skipped by the launch rule (`Admission`_), saturating. No interrupt,
       no parity.
   * - 0x100 to 0x13C
     - CHAIN_LOG0 to CHAIN_LOG15
     - RO
     - 0
     - [31:0] of ``CHAIN_LOGi`` holds bits ``32i+31`` to ``32i`` of the vector of the fail log
       head, zero when the head has no vector or the log is empty. No parity.
   * - 0x140
     - CHAIN_STATUS
     - RO
     - 0
     - [2:0] LEVEL (vectors in the chain log, 0 to 4), [8] OVERFLOW (a vector was dropped, set
       until the chain log has been emptied). No parity.

The memory and repair registers at 0x0C0 to 0x0D4 are given in `Memory and Repair Registers`_,
and the group registers at 0x0E0 and 0x0E4 in `Group Registers`_. The chain log behind
``CHAIN_LOG0`` to ``CHAIN_LOG15`` and ``CHAIN_STATUS`` is described in `Register Chain Log`_.

The protected registers and their REG numbers for ``PARITY_TEST`` and ``PARITY_STATUS`` are
TRIG_EN 0, BASE_SW 1, BASE_KEY_ON 2, BASE_KEY_OFF 3, BASE_TIMER 4, BUDGET 5, TIMER_PERIOD 6,
HS_TIMEOUT 7, STATUS_TIMEOUT 8, RESP_TIMEOUT 9, ATTEMPT_LIMIT 10, INJECT 11 and INT_ENABLE 12.

Parity
------

Each protected register stores one even parity bit per byte over the stored bits of that byte.
The parity is written with the value by every APB write and every hardware update, and checked
in every cycle. An error sets its bit in ``PARITY_STATUS`` one cycle later and
``INT_STATUS.PARITY`` and ``ALARM_STATUS.PARITY`` two cycles later, and they are set again in
every cycle while the error lasts. Rewriting the register with any value repairs its parity.

To test the check, software writes ``PARITY_TEST`` with FLIP set. The error then stays until the
register is rewritten, after which the alarm and interrupt can be cleared.

Interrupts and Alarms
---------------------

An interrupt status bit is set by its event and cleared by a 1 in ``INT_CLEAR``. ``irq`` is the
registered OR of ``INT_STATUS & INT_ENABLE``. The events are listed below.

.. list-table:: Interrupt events
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Event
   * - PROG_END
     - A program ended.
   * - PARITY
     - A parity error is present.
   * - START_REFUSED
     - A software start was refused.
   * - FAIL_LOG
     - An entry was written to the fail log.
   * - OVERRUN
     - A timer trigger found a program running.
   * - LINK_ERROR
     - The ring host reported a link error on any domain or on the group channel.
   * - CHAIN_OVERFLOW
     - A vector was dropped because the chain log was full (`Register Chain Log`_).

``ALARM_STATUS.PROGRAM`` is set at the end of a program whose result is not PASS. ``fc_alarm`` is
the registered OR of ``ALARM_STATUS`` and cannot be masked.

Register Fail Log
-----------------

The fail log is a FIFO of 16 entries filled by the scheduler from the endpoints' fail FIFOs.
``FAIL_LOG0`` to ``FAIL_LOG3`` show the head entry and ``FAIL_POP`` removes it. An entry that
arrives while the log is full is dropped, unless an entry is removed in the same cycle, and sets
OVERFLOW, which stays set until the log has been emptied.

The entries of one session reach the log in window order and are its first failing windows
without a gap. A session with up to eight failing windows logs all of them. A session with more
logs at least the first eight. It logs more only as far as the drain has removed entries from the
endpoint before its fail FIFO filled, because the first window that finds that FIFO full ends the
logging of the session. Entries of different domains can interleave, and every entry of a
session is in the log before the session's report on ``fc_event_valid``.

The fail FIFO of a chain capture session never overflows, so every failing window of such a
session reaches the log, and each is kept if the log has room. The vectors of the entries with
the chain flag are kept in the chain log of `Register Chain Log`_, in the same order, and
``FAIL_POP`` removes an entry together with its vector. Software reads ``FAIL_LOG0`` to
``FAIL_LOG3``, then ``CHAIN_LOG0`` to ``CHAIN_LOG15`` when CHAIN is set, and then writes
``FAIL_POP``.

Authentication and External Access
==================================

Unlock Structure
----------------

``jlb_auth`` gives a tester access to the scan network over JTAG once it has answered a
challenge with the PRESENT-80 encryption of that challenge under the device key. It has two
halves:

* the TAP ``jlb_auth_tap``, an IEEE 1149.1 controller clocked by ``tck`` with a 4-bit
  instruction register and the data registers of `TAP Instructions`_;
* the unlock engine ``jlb_auth_engine``, clocked by ``clk``, which takes challenges from the
  TRNG, runs the cipher ``jlb_present80``, keeps the lock state, the failure count and the
  lockout, and issues ring requests on the external channel of the ring host.

The halves exchange commands and replies through two bundled-data handshake crossings
(``jlb_cdc_hs``), one in each direction. The key and the cipher state stay inside the engine.
The key is loaded from ``otp_key`` at the start of a computation and cleared at its last step,
and the cipher state is cleared in the cycle after it has been compared. Neither reaches a data
register, a status bit or a port.

The parameter ``IdCode`` (default ``0x14A4_C001``) sets the IDCODE value. Its manufacturer field
is zero and must be set by the integrator.

Two devices that receive the same inputs and differ only in ``otp_key`` drive the same value on
every output in every cycle for as long as neither is unlocked. Once a response unlocks one of
them, the outputs differ only in the bits listed below and in what the unlock allows.

.. list-table:: Outputs that depend on the lock state
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Bits
   * - ``jtag_tdo`` in UNLOCK_STATUS
     - unlocked, lockout and fail_count (bits 3:0)
   * - ``jtag_tdo`` in RING_ACCESS
     - rdata, code and refused (bits 47:0 and 49)
   * - ``apb_prdata`` of ``AUTH_STATUS``
     - UNLOCKED, LOCKOUT and FAIL_COUNT (bits 3:0)

Unlock Ports
------------

The ports of ``jlb_auth`` are listed below. Types are those of ``jlb_pkg``.

.. list-table:: jlb_auth ports
   :header-rows: 1
   :widths: 28 6 8 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Controller clock and reset (asynchronous assertion, synchronous release).
   * - ``por_n``
     - in
     - 1
     - Power-on reset, asynchronous. The only reset of the failure count and lockout.
   * - ``tck``, ``trst_n``
     - in
     - 1
     - JTAG clock and test reset.
   * - ``jtag_tms``, ``jtag_tdi``
     - in
     - 1
     - Sampled on the rising edge of ``tck``.
   * - ``jtag_tdo``, ``jtag_tdo_en``
     - out
     - 1
     - Change on the falling edge of ``tck``. ``jtag_tdo_en`` is high in Shift-IR and Shift-DR.
   * - ``trng_valid``, ``trng_ready``, ``trng_data``
     - in, out, in
     - 1, 1, 64
     - TRNG word, taken when both valid and ready are high at a rising edge of ``clk``.
   * - ``otp_key_valid``, ``otp_key``
     - in
     - 1, 80
     - Device key. A computation waits until ``otp_key_valid`` is high.
   * - ``auth_host_req_valid``, ``auth_host_req_last``, ``auth_host_req_data``
     - out
     - 1, 1, 32
     - Request beats on the external channel (channel 4) of ``jlb_snet_host``.
   * - ``host_auth_req_ready``
     - in
     - 1
     - Beat taken when valid and ready are both high.
   * - ``host_auth_cpl_valid``, ``host_auth_cpl``
     - in
     - 1, ``chan_cpl_t``
     - Completion of the request.
   * - ``sched_auth_busy``
     - in
     - 1
     - A test program is running. Ring requests are refused while it is high.
   * - ``auth_sched_relock_p``
     - out
     - 1
     - One-cycle pulse when access is relocked after having been unlocked.
   * - ``auth_regs_unlocked``, ``auth_regs_lockout``, ``auth_regs_fail_count``
     - out
     - 1, 1, 2
     - Lock state for the register block.

TAP Instructions
----------------

The instruction register is 4 bits wide. It captures ``0001`` in Capture-IR and is set to IDCODE
by ``trst_n`` and in Test-Logic-Reset. A new instruction takes effect on the rising edge of
``tck`` that leaves Update-IR. The instructions and the lengths of the data registers they select
are listed below. Codes not in the table select the BYPASS register.

.. list-table:: TAP instructions
   :header-rows: 1
   :widths: 22 10 12 56

   * - Instruction
     - Code
     - DR length
     - Function
   * - IDCODE
     - 0x1
     - 32
     - Captures ``IdCode``. Reset instruction.
   * - CHALLENGE
     - 0x8
     - 65
     - Update-IR requests a fresh challenge. Capture-DR loads the challenge and its ready bit.
   * - RESPONSE
     - 0x9
     - 64
     - Captures zero. Update-DR submits the shifted 64-bit response.
   * - UNLOCK_STATUS
     - 0xA
     - 8
     - Captures the unlock status.
   * - RING_ACCESS
     - 0xB
     - 51
     - Captures the result of the last ring request. Update-DR submits a new request.
   * - BYPASS
     - 0xF
     - 1
     - Captures zero.

Data registers shift from the most significant bit (nearest TDI) towards bit 0, which drives TDO.
Bit 0 of a register is the first bit out.

Data Registers
--------------

CHALLENGE
~~~~~~~~~

The CHALLENGE register holds the challenge in bits 63:0 and a ready bit in bit 64. Ready is low
from the Update-IR that requested the challenge until the challenge has arrived from the engine.
A Capture-DR taken before that captures zero. The tester scans the register again until ready is
high. Scanning the register does not request another challenge.

UNLOCK_STATUS
~~~~~~~~~~~~~

The layout of the 8-bit UNLOCK_STATUS register is given below.

.. list-table:: UNLOCK_STATUS
   :header-rows: 1
   :widths: 12 22 66

   * - Bit
     - Field
     - Meaning
   * - 0
     - unlocked
     - Ring access is open. Low means locked.
   * - 1
     - lockout
     - Three failures have been counted since ``por_n``.
   * - 3:2
     - fail_count
     - Failures counted since ``por_n``, saturating at 3.
   * - 4
     - busy
     - A response has been submitted and its result is not yet known.
   * - 5
     - challenge_fresh
     - A challenge is waiting for its attempt.
   * - 6
     - ring_pending
     - A ring request has been submitted and has not completed.
   * - 7
     - valid
     - The other fields have been received from the engine since the last reset of either side.

RING_ACCESS
~~~~~~~~~~~

A request is shifted into RING_ACCESS with the layout below. It is submitted at Update-DR when
the submit bit is set and no earlier request is pending. A scan with submit low only reads the
result of the last request, so the tester can poll without sending traffic.

.. list-table:: RING_ACCESS as shifted in
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - data
     - Write data. Ignored for a read.
   * - 42:32
     - addr
     - Register address at the destination.
   * - 43
     - write
     - 1 for WRITE, 0 for READ.
   * - 47:44
     - dst
     - Destination node.
   * - 48
     - submit
     - Submit the request at Update-DR.
   * - 50:49
     - reserved
     - Ignored.

The captured value holds the result of the last request, as listed below. Done is cleared when a
new request is submitted and in Test-Logic-Reset.

.. list-table:: RING_ACCESS as captured
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - rdata
     - Read data, ``rdata[0]`` of the completion.
   * - 47:32
     - code
     - Response code of the completion.
   * - 48
     - link_error
     - The host gave up on the request, or it was cut by a controller reset.
   * - 49
     - refused
     - Refused with no ring traffic.
   * - 50
     - done
     - The result belongs to the last submitted request.

Unlock Sequence
---------------

The tester unlocks access as follows:

1. Load CHALLENGE. Update-IR sends a challenge request to the engine, which takes the next TRNG
   word as the challenge. ``trng_ready`` is high only while a challenge request waits for its
   word, so one word is taken per request.
2. Scan CHALLENGE until bit 64 is set, and read the challenge from bits 63:0.
3. Encrypt the challenge with PRESENT-80 under the device key.
4. Load RESPONSE and shift in the ciphertext. Update-DR submits it.
5. Load UNLOCK_STATUS and scan it until valid is set and busy is clear. Unlocked then gives the
   result.

With ``tck`` at 50 MHz and the TRNG and OTP ready, a challenge is ready about 8 TCK cycles after
Update-IR and an attempt result about 14 TCK cycles after Update-DR. A tester that waits 20 TCK
cycles in Run-Test/Idle before the next scan normally reads the result on the first scan.

The engine loads the challenge and the key into ``jlb_present80``, runs 31 rounds and the final
key addition at one step per ``clk`` cycle, and compares the result with the response in the next
cycle. The comparison is made 34 cycles after the start, whatever the data. The rules of an
attempt are listed below.

* Each challenge allows one attempt, and a submitted response uses up the current challenge.
* A challenge request ends the previous challenge, even before the new one has arrived.
* A response with no challenge waiting is compared against a stale value and always counts as a
  failure.
* A response that matches the ciphertext of a waiting challenge unlocks access.
* Any other response counts one failure and relocks access if it was open.
* After the third failure the engine is locked out until ``por_n``, and later responses are
  dropped without a computation.

A successful unlock does not clear the failure count. A second response that arrives while a
computation runs waits in the crossing until the computation ends.

Ring Access
-----------

An accepted request is sent on the external channel as the beats below, one request at a time.

.. list-table:: External channel beats
   :header-rows: 1
   :widths: 14 14 72

   * - Beat
     - last
     - Data
   * - 0
     - 1 for READ
     - ``chan_cmd_t`` with dst, op WRITE or READ, len 1, addr and reserved zero.
   * - 1
     - 1
     - Write data (WRITE only).

The completion is returned with its ``link_error``, ``code`` and ``rdata[0]``. A request is
refused, with no ring traffic, when access is locked, when ``sched_auth_busy`` is high in the
cycle it reaches the engine, or while an earlier request is still out after a relock or a TAP
reset. A request already on the channel always runs to its completion. A relock pulse is sent
whenever access is relocked after an unlock, so the scheduler can abort sessions that the tester
started.

Unlock Resets
-------------

Each reset acts as listed below.

.. list-table:: Resets of the unlock unit
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect
   * - ``por_n``
     - Resets everything, including the failure count and the lockout. The TAP is held in
       Test-Logic-Reset and ``jtag_tdo_en`` is low while ``por_n`` is low, as with ``trst_n``.
       The release reaches the TAP through a two-flop ``tck`` reset synchronizer, so the TAP
       stays in Test-Logic-Reset at the first two rising edges of ``tck`` after ``por_n``
       rises and leaves it at the first edge after them with TMS low.
   * - ``rst_n``
     - Resets the engine and relocks access. It is sampled by a two-flop synchronizer, so the
       engine enters reset two ``clk`` edges after ``rst_n`` falls and leaves it two edges after
       it rises. ``trng_ready`` and the request valid of the external channel are gated by
       ``rst_n`` itself, so no transfer is accepted in between. The failure count and the
       lockout keep their values.
   * - ``trst_n``
     - Resets the TAP and every ``tck`` register, and relocks access. The TAP controller leaves
       Test-Logic-Reset on the first rising edge of ``tck`` with TMS low after ``trst_n`` rises.
   * - Test-Logic-Reset
     - Sets IDCODE, clears the challenge, the ring result and every command not yet sent, and
       relocks access.

Only ``por_n`` clears the failure count and the lockout. The count changes only on a ``clk``
edge, and its input logic is reset through the synchronizer, so an ``rst_n`` edge never corrupts
it. The tester sees the resets as follows.

* After ``rst_n`` the status valid bit is low until the engine has restarted, and then shows
  access locked with the failure count unchanged. A challenge that was waiting is lost and must
  be requested again, and a response submitted before the new challenge counts as a failure. An
  attempt counts only if the engine is still out of reset in the cycle after its result (34
  cycles after its start). Otherwise it is abandoned and counts nothing. This holds for an
  ``rst_n`` pulse of any length, also one shorter than two TCK periods, and a response is
  never taken by the engine a second time after the reset.
* A ring request that was out when the engine entered reset completes with link_error set. It
  may or may not have been applied at its destination.
* After ``trst_n`` or Test-Logic-Reset the tester must request a new challenge. A computation
  under way cannot unlock, but a mismatch still counts as a failure.
* A command submitted while the engine is in reset is held and sent when the engine has
  restarted.

Note that ``trst_n`` reaches the TAP controller without a release synchronizer, as the standard
requires, so its release must meet the recovery time to ``tck``. The tester should hold TMS high
around the release or release it between ``tck`` edges. A scan cut by ``por_n`` or ``trst_n``
is lost. The tester holds TMS high from the next falling edge of ``tck`` until the release, and
its first access after the release takes the TAP from Test-Logic-Reset to Run-Test/Idle with
TMS low.

``por_n`` comes from the chip and can be released at any phase of ``tck``, which is why its
release is synchronized. After ``por_n`` the tester must apply at least five TCK with TMS high
before its first access. This covers the two edges of the synchronizer and reaches
Test-Logic-Reset from any state. While ``tck`` is stopped after ``por_n``, the TAP and every
``tck`` register stay in reset, and the engine sees the TAP in reset.

Memory BIST and Repair
======================

Each scan domain holds up to eight embedded SRAMs, reached through memory collars outside the
block. A collar connects the domain's memory test bus to its memory while test enable is high and
the bus selects it. It also holds the memory's repair register, which replaces up to two rows and
one data bit (IO column) with spares. The repair registers of a domain form one serial repair
chain, with a shift stage and an update stage in every collar. The collars, memories and fuse
controller are testbench models.

Two units join each domain cluster, both driven by the endpoint. ``jlb_mbist`` is the March
engine, which generates addresses, operations and backgrounds, compares reads and keeps the
per-memory fail flags and the memory fail FIFO. ``jlb_bisr`` shifts a repair image into the
chain, reads it back and gives the update strobe. A session has a kind, carried in the START
write, as listed below.

.. list-table:: Session kinds
   :header-rows: 1
   :widths: 12 8 80

   * - Kind
     - Code
     - Session
   * - LOGIC
     - 0
     - Logic BIST of `Domain Datapath`_.
   * - MEMORY
     - 1
     - March test of the enabled memories with the setup block of the endpoint.
   * - REPAIR
     - 2
     - Load of the repair image of the endpoint into the repair chain.

Every kind uses the session states, isolation, reset and release handshakes, abort path, status
word, tags and credits of `Domain Endpoint`_. During MEMORY and REPAIR sessions ``dom_clk_en``
is high and ``dom_scan_en`` low, because the collars and memories run on the domain's clock.

Memory and Repair Ports
-----------------------

The ports below are added to ``jlb_top``, one set per domain ``d``. Every output is driven from a
flop and is reset by the cluster reset of its domain, which samples the controller reset and the
domain's power flag (`Ports, Clocks and Resets`_). It has the value given in the table from the
second ``clk`` edge after the controller reset asserts or the synchronized ``dom_pwr_on`` falls,
and while ``por_n`` is low. Every input is registered before use. ``dom_repair_done`` is the
exception to the reset rule, because it is reset by ``por_n`` only.

.. list-table:: Memory and repair ports of jlb_top
   :header-rows: 1
   :widths: 26 6 10 8 50

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``dom_mem_test_en[d]``
     - out
     - 4
     - 0
     - Collars take their memories from function.
   * - ``dom_mem_sel[d]``
     - out
     - 4 x 3
     - 0
     - Memory index 0 to 7.
   * - ``dom_mem_addr[d]``
     - out
     - 4 x 16
     - 0
     - Word address.
   * - ``dom_mem_we[d]``, ``dom_mem_re[d]``
     - out
     - 4 each
     - 0
     - Write and read enables. At most one of them is high in a cycle.
   * - ``dom_mem_wdata[d]``
     - out
     - 4 x 64
     - 0
     - Write data. Bits at and above the data width of the memory are zero.
   * - ``dom_mem_rdata[d]``
     - in
     - 4 x 64
     - ``-``
     - Read data, valid ``read latency`` cycles after the read enable.
   * - ``dom_rep_shift[d]``, ``dom_rep_update[d]``
     - out
     - 4 each
     - 0
     - Repair chain shift enable and update strobe.
   * - ``dom_rep_si[d]``, ``dom_rep_so[d]``
     - out, in
     - 4 each
     - 0, ``-``
     - Serial input and output of the repair chain.
   * - ``dom_repair_done[d]``
     - out
     - 4
     - 0
     - The repair of the domain is loaded. The chip's reset controller holds the domain's
       function until it is high.
   * - ``fuse_shadow_valid``
     - in
     - 1
     - ``-``
     - The fuse controller has filled the fuse shadow. Asynchronous, synchronized with two flops.

The memory ports move only during a MEMORY session, from the start of its engine run to its end.
``dom_mem_test_en`` is never high during the reset and release handshakes, and never while the
domain is not isolated. The repair chain ports move only during a REPAIR session.
``jlb_top`` has two parameters for the reset values of the repair registers, listed below.

.. list-table:: Parameters of jlb_top
   :header-rows: 1
   :widths: 24 10 66

   * - Parameter
     - Default
     - Meaning
   * - ``RepairBaseReset``
     - 0
     - Reset value of ``REPAIR_BASE``.
   * - ``RepairAutoReset``
     - 0
     - Reset value of ``REPAIR_AUTO_EN``. A domain whose bit is set is repaired after
       ``por_n`` with no software.

Memory Test Bus
---------------

The collar of memory ``m`` takes the bus while ``dom_mem_test_en`` is high and ``dom_mem_sel``
equals ``m``. A write (``dom_mem_we``) is applied at the end of its cycle. A read
(``dom_mem_re``) returns the word at ``dom_mem_addr`` on ``dom_mem_rdata`` exactly ``read
latency`` cycles later, where ``read latency`` (1 to 4) is the setting of that memory in the setup
block. A read in cycle ``t`` that follows a write of the same address in cycle ``t-1`` returns
the written word. Bits of ``dom_mem_rdata`` at and above the data width are ignored.

Setup Block
-----------

A memory session is set up by the 16 words of ``EP_MEM_SETUP0`` to ``EP_MEM_SETUP15``, written by
one 16-word WRITE. Words 0 to 7 configure memories 0 to 7 in the layout below
(``mem_cfg_t``).

.. list-table:: Memory configuration word
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``words_m1``
     - Word count ``N`` minus one (1 to 65,536 words). Addresses run from 0 to ``N-1``.
   * - 21:16
     - ``width_m1``
     - Data width minus one (1 to 64 bits).
   * - 25:24
     - ``col_bits``
     - Column address bits ``c`` (0 to 3), the low bits of the address.
   * - 29:28
     - ``read_latency_m1``
     - Read latency minus one (1 to 4 cycles).

Words 8 to 11 hold the March elements, element ``e`` in bits ``16*(e mod 2)+15`` to
``16*(e mod 2)`` of word ``8 + e/2`` (``march_elem_t``). Word 12 bits 2:0 hold
``elem_count_m1``, the number of elements minus one (1 to 8). Words 13 to 15 and bits not named
are reserved. The element layout is given below.

.. list-table:: March element
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``ops``
     - Operation ``k`` in bits ``2k+1:2k``: bit ``2k+1`` is 1 for a write and 0 for a read,
       bit ``2k`` is 1 for the inverse of the background and 0 for the background itself.
   * - 14:12
     - ``op_count_m1``
     - Operations in the element minus one (1 to 6). The values 6 and 7 are invalid.
   * - 15
     - ``down``
     - Address order: 0 up (0 to ``N-1``), 1 down (``N-1`` to 0).

The elements express MATS+, March C-, March SS and March LR. March C- is
``{up(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); up(r0)}``, ten operations per word,
where an element of any order is written as up.

Backgrounds
-----------

The START of a memory session selects up to four backgrounds with its background mask. For the
word at address ``a`` of a memory with ``c`` column address bits, the row is ``a >> c`` and the
column is ``a mod 2^c``. Bit ``j`` of the background word ``B(a)`` is given below, and bits at and
above the data width are zero. An operation with the inverse bit set uses ``B(a)`` inverted
within the data width.

.. list-table:: Backgrounds
   :header-rows: 1
   :widths: 10 22 68

   * - Index
     - Name
     - Bit ``j`` of ``B(a)``
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - ``(row + column + j) mod 2``
   * - 2
     - row stripe
     - ``row mod 2``
   * - 3
     - column stripe
     - ``(column + j) mod 2``

March Engine
------------

The engine tests the enabled memories in index order. On each it runs the whole algorithm once
for each selected background, in index order, with every element in order and, within an
element, every address in the element's order and every operation of the element at that
address. It issues one operation per cycle, with no idle cycle between operations, addresses,
elements or backgrounds of one memory.

A write drives ``B(a)`` or its inverse on ``dom_mem_wdata``. A read is compared in a pipeline
whose depth follows the read latency of the memory, and its expected word is ``B(a)`` or its
inverse, as for a write. The failing bits of a read are the registered read data XOR the
expected word, limited to the data width. A read with any failing bit is a failing read: it sets
the sticky fail flag of its memory and adds one to the failing read count, which saturates at
``2^24 - 1``. The flags and the count are cleared by an accepted START of any kind.

The engine run of a session starts in the cycle in which ``dom_mem_test_en`` rises and ends in the
cycle in which it falls. Each enabled memory ``m`` takes one select cycle, in which
``dom_mem_sel`` shows ``m`` and no operation is issued, then ``b*k*N_m`` operation cycles, then
``L_m + 2`` drain cycles in which the last reads are compared. Here ``b`` is the number of
selected backgrounds, ``k`` the total number of operations of all elements, ``N_m`` the word
count and ``L_m`` the read latency of the memory. ``dom_mem_test_en`` is therefore high for
exactly ``sum over m of (b*k*N_m + L_m + 3)`` cycles. The first memory's select cycle starts two
cycles after the endpoint enters RUN, and the endpoint leaves RUN in the cycle after
``dom_mem_test_en`` falls.

Memory Fail FIFO
----------------

The first failing reads of a session are pushed to an 8-entry memory fail FIFO in the order of
their reads, with the fields below (``mem_fail_entry_t``). Entries get running indices from 0 at
START, and the endpoint removes the head by naming its index, as for the logic fail log. The
first failing read that finds the FIFO full sets the overflow flag, and from then on nothing more
is logged in the session, so the FIFO always holds the first failing reads without a gap. Later
failing reads are only counted. A push and a remove in the same cycle are both applied, and the
push sees the count before the remove.

.. list-table:: Memory fail record
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Width
     - Meaning
   * - ``memory``
     - 3
     - Memory index.
   * - ``background``
     - 2
     - Background index.
   * - ``element``
     - 3
     - Element index.
   * - ``operation``
     - 3
     - Position of the failing read among the operations of its element (0 to 5).
   * - ``address``
     - 16
     - Word address.
   * - ``fail_bits``
     - 64
     - Failing bits, zero at and above the data width.

Repair Chain
------------

A repair session loads an image of ``n`` bits (1 to 512) from ``EP_REPAIR_IMAGE0`` to
``EP_REPAIR_IMAGE15`` (word ``i`` bit ``j`` is image bit ``32i+j``) with ``n`` taken from
``EP_REPAIR_LEN``. The chain stage next to ``dom_rep_so`` is stage 0. On each cycle in which
``dom_rep_shift`` is high, every stage takes the value of the stage above it, and stage ``n-1``
takes ``dom_rep_si``. ``dom_rep_so`` shows stage 0 in the same cycle. The update stages copy the
shift stages in a cycle in which ``dom_rep_update`` is high.

``jlb_bisr`` holds ``dom_rep_shift`` high for exactly ``2n`` consecutive cycles. In shift cycle
``k`` of each pass (``k`` from 0 to ``n-1``) ``dom_rep_si`` carries image bit ``k``, so after
the first pass stage ``i`` holds image bit ``i``. In shift cycle ``k`` of the second pass
``dom_rep_so`` must show image bit ``k``, and it is compared with it. The second pass shifts the
same image in again, so a chain that matches ends loaded. When every bit of the second pass
matched, ``dom_rep_update`` is high for one cycle, three cycles after the last shift cycle, and
the verdict is PASS. On any mismatch no update is given and the verdict is FAIL. A chain that is
longer or shorter than ``n``, broken or stuck therefore never receives an update, unless its
output happens to match every bit.

The collars' repair register format is the collar's own, and the block shifts the image as
opaque bits. The testbench collar uses the format below, per memory in chain order from stage 0.

.. list-table:: Testbench collar repair register
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``row0_en``, ``row0``
     - 1, 16
     - First spare row enable and the row it replaces.
   * - ``row1_en``, ``row1``
     - 1, 16
     - Second spare row enable and the row it replaces.
   * - ``col_en``, ``col``
     - 1, 6
     - Spare IO enable and the data bit it replaces.

Repair Done
-----------

Each domain has a repair-loaded flag, which drives ``dom_repair_done``. The flag is kept in
``jlb_iso`` with the isolation state and reset only by ``por_n``, so a controller reset, which
leaves the collars' repair in place, keeps it. It is set in the cycle of ``dom_rep_update``,
which is given only by a passing repair session. It is cleared in every cycle in which
``dom_pwr_on`` of the domain, synchronized by two flops reset by ``por_n`` only, is low, because
the repair registers lose their content at power-down. Clear wins over set.

Endpoint Additions
------------------

The endpoint registers below are added to `Endpoint Registers`_. Writes to the setup block, image
and length registers are refused with ``RESP_BUSY`` while a session is active.

.. list-table:: Memory and repair endpoint registers
   :header-rows: 1
   :widths: 12 18 7 38 10 15

   * - Address
     - Name
     - Access
     - Fields
     - Reset
     - Refusals
   * - 0x040 to 0x04F
     - EP_MEM_SETUP0 to 15
     - RW
     - Setup block (`Setup Block`_)
     - 0
     - BUSY while active
   * - 0x050 to 0x05F
     - EP_REPAIR_IMAGE0 to 15
     - RW
     - Image bits ``32i+31`` to ``32i``
     - 0
     - BUSY while active
   * - 0x060
     - EP_REPAIR_LEN
     - RW
     - ``len_m1[8:0]``, image length minus one
     - 0
     - BUSY while active
   * - 0x061
     - EP_MEM_RESULT
     - RO
     - ``fail_reads[31:8]`` (saturating), ``fail_flags[7:0]``
     - 0
     -
   * - 0x062
     - EP_REPAIR_RESULT
     - RO
     - ``first_mismatch[24:16]`` (bit index, valid with ``mismatch``), ``mismatch[1]``,
       ``updated[0]``
     - 0
     -

``EP_CTRL`` gains the fields of the START below (``ep_ctrl_t``). Reads return the fields of the
last accepted START with ``start`` zero.

.. list-table:: EP_CTRL
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``start``
     - 1 starts a session.
   * - 2:1
     - ``kind``
     - Session kind (0 LOGIC, 1 MEMORY, 2 REPAIR).
   * - 15:8
     - ``tag``
     - Session tag.
   * - 23:16
     - ``mem_enable``
     - MEMORY: memories to test.
   * - 27:24
     - ``bg_enable``
     - MEMORY: backgrounds to run.

A START is refused with ``RESP_REFUSED`` in the cases of `Session States`_ and in the following:
kind 3, a MEMORY START with ``mem_enable`` or ``bg_enable`` zero, or with an ``op_count_m1`` of 6
or 7 in any element up to ``elem_count_m1``. The LOGIC checks of ``pattern_count``,
``window_len`` and ``reseed_interval`` apply to LOGIC only.

In a MEMORY or REPAIR session the endpoint starts ``jlb_mbist`` or ``jlb_bisr`` where a LOGIC
session starts the sequencer, and enters DRAIN in the cycle after the engine reports done. DRAIN
then waits for the engine to be idle. The verdict of a MEMORY session is FAIL when any fail flag
is set, and of a REPAIR session when any bit mismatched, with ABORT and ERROR before them as in
`Verdicts`_. PASS needs the engine to have reported done, and a session that ends without it
and with no other verdict is given ERROR.

The fail read registers serve the fail FIFO of the kind of the last accepted START. A memory entry
is shown as follows, and ``kind`` (``EP_FAIL_HEAD0[29]``) is 1 for it and 0 for a logic entry.

.. list-table:: Fail head of a memory entry
   :header-rows: 1
   :widths: 18 82

   * - Register
     - Fields
   * - EP_FAIL_HEAD0
     - ``valid[31]``, ``overflow[30]``, ``kind[29]``, ``index[23:16]``, ``address[15:0]``
   * - EP_FAIL_HEAD1
     - ``count[19:16]``, ``operation[14:12]``, ``element[10:8]``, ``background[5:4]``,
       ``memory[2:0]``
   * - EP_FAIL_HEAD2, 3
     - ``fail_bits`` 31:0 and 63:32

In a MEMORY session the status word carries the fail flags in place of the counts, so the flags
always belong to the verdict they come with: ``goldens_used_low`` holds flags 7:4 and
``seeds_used_low`` flags 3:0. ``windows_failed_low`` is zero in MEMORY and REPAIR sessions, and
the seed and golden fields are zero in REPAIR sessions. ``fail_count`` and ``fail_overflow`` come
from the memory fail FIFO in a MEMORY session.

Abort stops the engine or the chain at once. ``dom_mem_test_en``, the enables and
``dom_rep_shift`` fall in the next cycle, reads in flight are discarded and ``dom_rep_update`` is
never given. The session then takes the reset and release path with verdict ABORT. A
controller reset or power loss puts every memory and repair output other than
``dom_repair_done`` at its reset value from the second ``clk`` edge after the controller reset
asserts or the synchronized ``dom_pwr_on`` falls (the fourth edge after ``dom_pwr_on`` falls at
the pin).

Memory Descriptor
-----------------

Byte 0 bits 3:2 of a descriptor give its kind: 0 LOGIC (`Descriptor`_) and 1 MEMORY. A
descriptor of kind 2 or 3 is skipped with ERROR. A MEMORY descriptor has the layout below, and
its other bytes are reserved. A MEMORY descriptor with the launch mode bit or the chain capture
bit of a LOGIC descriptor (byte 5 bit 6 or bit 7) set is skipped with ERROR (`Admission`_).

.. list-table:: MEMORY descriptor
   :header-rows: 1
   :widths: 12 12 20 56

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 0
     - 1:0, 3:2, 7
     - domain, kind, last
     - As in a LOGIC descriptor, kind 1.
   * - 1
     - 7:0
     - weight
     - Power weight.
   * - 2
     - 7:0
     - memory enable mask
     - Memories to test. Zero is skipped with ERROR.
   * - 3
     - 3:0
     - background mask
     - Backgrounds to run. Zero is skipped with ERROR.
   * - 7
     - 3:0
     - member mask
     - As in a LOGIC descriptor.
   * - 16 to 19
     - 31:0
     - setup block address
     - 64 bytes. Bits 5:0 are ignored.

A MEMORY descriptor at the head is admitted, under the budget as any other, when its domain's
repair is loaded or the domain's automatic repair is off. While a repair request of its domain is
pending it waits at the head. Otherwise it is skipped with ERROR. The session sends, in order, a
WRITE of 1 word at ``EP_CFG2``, a WRITE of 16 words at ``EP_MEM_SETUP0`` once the 8 beats of the
setup block have arrived, and the START with kind MEMORY, the tag and both masks. The START is
held while another domain has its configuration, mask, setup or image write still to send. It
then waits for the tagged ENDED and drains the fail FIFO as a LOGIC session does. Fail log
entries carry the kind.

The memory fail flags of the first tagged ENDED status word of the session go to ``MEM_FLAGS`` of
the domain when that word is taken, and the register shows them at most six cycles after the
word reaches the scheduler. This holds also when the session has taken the abort path in the same
cycle or earlier (power loss, program abort), as long as the word arrives before the domain's
next admission, because a STATUS sent before a power loss can still be on the ring when the loss
is seen. The verdict is then ERROR or ABORT (`Session Abort Path`_). The domain is not admitted
again, and the program does not end, before the flags have been written. ``MEM_FLAGS`` of the
domain is cleared when the domain's next MEMORY session is admitted.

Repair Requests
---------------

Repairs are not part of test programs. Each domain has a repair request, which is raised:

* for every domain whose bit in ``REPAIR_AUTO_EN`` is set and whose ``dom_repair_done`` is low,
  in the first cycle after the scheduler's own reset is released, which is the third cycle
  after the release of the controller reset (``por_n`` or ``rst_n``);
* for every domain whose bit in ``REPAIR_AUTO_EN`` is set, at a power return of the domain;
* by a write of 1 to its bit of ``REPAIR_REQ``.

A power return is a rise of the domain's power flag as the scheduler sees it
(``dom_pwr_on_sync`` of `Domain Cluster`_) after the flag has been low. That flag rises a few
cycles after every release of the controller reset, when the cluster reset ends, so a low flag
in the first seven cycles after the release of the scheduler's own reset (the first nine after
the controller reset) is not counted. A flag that is still low after them and rises later is a
power return, also when the domain was never powered since the reset.

A pending request waits until the synchronized ``fuse_shadow_valid`` is high. It is then admitted,
ahead of the program's head descriptor and whether or not a program runs, when its domain has no
session, its endpoint and channel are idle, its power is on, ``abort_req`` is low, no program is
in its ABORT state (``STATUS.ABORTING`` low), and the budget allows ``REPAIR_WEIGHT`` (sampled at
admission) on top of the admitted weight. Repairs wait during a program abort because the abort
aborts every repair session, so a repair admitted then would be aborted at once and admitted
again. Requests of several domains are admitted in domain order. The request stays pending
through an ABORT verdict and is cleared when its session ends with any other verdict.

A program's CLEAN state leaves a domain with a repair session alone, and a program abort aborts
every repair session. The DRAIN and ABORT states of a program do not wait for repair sessions,
because repairs are not part of programs. A program can therefore end, and a new one start,
while a repair session runs or is still on its abort path.

The repair table holds one 128-byte entry per domain at ``REPAIR_BASE + 128*d``, read as one
16-beat burst. Its layout is given below.

.. list-table:: Repair table entry
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0 to 3
     - length
     - Bits 9:0 give the chain length ``n``, 1 to 512. Other bits are reserved.
   * - 4 to 7
     - CRC
     - CRC-32 of bytes 0 to 3 followed by bytes 64 to 127.
   * - 8 to 63
     - reserved
     - Not covered by the CRC.
   * - 64 to 127
     - image
     - Image bit ``i`` is bit ``i mod 8`` of byte ``64 + i/8``.

The CRC is the CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, reflected input and output, initial
value and final XOR 0xFFFFFFFF), computed over the 68 bytes in address order. The session context
checks the CRC and the length before it sends anything. On a mismatch, a length of 0 or above 512,
or a read error, the session ends with ERROR and nothing is sent on the ring. Otherwise it
sends a WRITE of 1 word at ``EP_CFG2``, a WRITE of 16 words at ``EP_REPAIR_IMAGE0``, a WRITE of 1
word at ``EP_REPAIR_LEN`` and the START with kind REPAIR, and waits for the tagged ENDED. A repair
session gives one report, on ``fc_event_valid`` and in ``VERDICT`` of its domain like any
session, and its verdict in ``REPAIR_STATUS``. It does not count toward a program's result. A
repair that ends FAIL or ERROR sets ``ALARM_STATUS.REPAIR`` and ``INT_STATUS.REPAIR_FAIL`` and
leaves ``dom_repair_done`` low, so the domain stays held until software writes ``REPAIR_REQ``.

Memory and Repair Registers
---------------------------

The registers below are added to `Register Map`_. ``REPAIR_BASE``, ``REPAIR_AUTO_EN`` and
``REPAIR_WEIGHT`` are protected by parity as REG 13, 14 and 15.

.. list-table:: Memory and repair registers
   :header-rows: 1
   :widths: 9 17 7 14 53

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0C0
     - REPAIR_BASE
     - RW
     - ``RepairBaseReset``
     - [31:7] repair table base address.
   * - 0x0C4
     - REPAIR_AUTO_EN
     - RW
     - ``RepairAutoReset``
     - [3:0] automatic repair of domain d.
   * - 0x0C8
     - REPAIR_WEIGHT
     - RW
     - 0x10
     - [7:0] power weight of a repair session.
   * - 0x0CC
     - REPAIR_REQ
     - WO
     - 0
     - [3:0] 1 raises the repair request of domain d.
   * - 0x0D0
     - REPAIR_STATUS
     - RO
     - 0
     - [3:0] DONE (``dom_repair_done``), [7:4] PENDING, [8+3d+2:8+3d] last repair verdict of
       domain d.
   * - 0x0D4
     - MEM_FLAGS
     - RO
     - 0
     - [8d+7:8d] memory fail flags of domain d's last MEMORY session.

The fail log gains ``FAIL_LOG0[29]`` KIND. For a memory entry ``FAIL_LOG0[15:0]`` holds the
address, ``FAIL_LOG1[15:0]`` the memory, background, element and operation in the layout of
``EP_FAIL_HEAD1``, and ``FAIL_LOG2`` and ``FAIL_LOG3`` the failing bits. ``INT_STATUS``,
``INT_ENABLE`` and ``INT_CLEAR`` gain bit 6 REPAIR_FAIL (a repair ended FAIL or ERROR) and bit 7
POWER_RETURN (a power return of any domain, as defined in `Repair Requests`_).
``ALARM_STATUS`` and ``ALARM_CLEAR`` gain bit 2 REPAIR and bit 3 POWER_RETURN for the same
events. ``PARITY_STATUS`` grows to bits 15:0.

Memory Session Time
-------------------

From the cycle in which the endpoint applies the START to the cycle in which ``dom_mem_test_en``
rises, the session takes the isolation handshake and two cycles. The engine run then takes
``sum over m of (b*k*N_m + L_m + 3)`` cycles (`March Engine`_). For March C- (``k = 10``) with
one background on one memory of 1,024 words with read latency 3, the engine run is exactly
10,246 cycles. ``make test`` measures it.

Memory and Repair Requests that Meet
------------------------------------

The cases below meet in the memory and repair paths.

.. list-table:: Memory and repair requests that meet
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - A repair request is raised while the domain's repair session runs
     - The request is kept and served after that session has ended, whatever its verdict.
   * - A repair request and the program's head descriptor can both be admitted
     - The repair is admitted first. The head is admitted in a later cycle if the budget still
       allows it.
   * - Power returns to a domain during the report of its repair session cut by the power loss
     - The request raised by the power return is kept (first row), so the domain is repaired
       again.
   * - ``rst_n`` during a repair session
     - The chain outputs fall at the second ``clk`` edge after the assertion. An update is
       given only when the chain reaches it at the first edge, and it then sets
       ``dom_repair_done`` as in a passing session. Otherwise ``dom_repair_done`` keeps its
       value. The request is raised again at the release if automatic repair is on and the
       flag is low.
   * - ``dom_rep_update`` and the synchronized power flag low in the same cycle
     - The flag is cleared.
   * - A write to the setup block, image or length while a session is active
     - Refused with ``RESP_BUSY``, nothing changes.
   * - A memory fail FIFO push and a remove in one cycle
     - Both are applied, and the push sees the count before the remove.
   * - ``fuse_shadow_valid`` falls while a request is admitted
     - The admitted session runs on. Requests not yet admitted wait again.
   * - Power loss or program abort around the tagged ENDED word of a MEMORY session
     - The verdict is that of the word if the word is taken first, and ERROR or ABORT otherwise
       (`Session Abort Path`_). The flags of the word go to ``MEM_FLAGS`` in both cases if the
       word arrives before the domain's next admission (`Memory Descriptor`_).
   * - A repair request during a program abort
     - Admitted after the program has left its ABORT state and ``abort_req`` is low.

Broadcast to Identical Domains
==============================

Domains built from one netlist, such as the two cores of a lockstep pair, take the same
configuration, mask or setup block, seeds and golden signatures. A group session sends these once,
as group writes that every member applies, instead of once per domain. Every member still runs
its own session: isolation, shifting or the March engine, compare, verdict, fail FIFO, ENDED
status, weight, fault collector event and ``VERDICT`` register are per member, exactly as for
the same descriptor run on that domain alone. At most one group session runs at a time, and it
has one tag. A REPAIR session is never grouped.

Group Packets
-------------

Two request types carry the group stream. Their header ``dst`` field is the member mask (bit
``d`` for node ``d``) and their ``seq`` is taken from one group sequence space, modulo 16, shared
by every group and separate from the per-destination spaces. ``len``, ``addr``, payload and
trailer are as for WRITE and SYNC, and the CRC is computed the same way.

.. list-table:: Group packet types
   :header-rows: 1
   :widths: 8 10 16 10 30 26

   * - ``op``
     - Name
     - Direction
     - ``len``
     - Payload words
     - ``seq``
   * - 0x4
     - GWRITE
     - host to members
     - 1 to 16
     - ``len``, written to ``addr`` to ``addr+len-1``
     - Group sequence number
   * - 0x5
     - GSYNC
     - host to members
     - 0
     - 0
     - Group sequence number of the GSYNC

STATUS and NACK carry the group acknowledgement in bits 3:0 of the header ``addr`` field
(``resp_addr_t``), and bits 10:4 are zero. The group acknowledgement is the endpoint's group
expected sequence number, taken at the header as for the per-destination acknowledgement in
``seq``. RDATA keeps ``addr`` 0. The per-destination rules of `Endpoint Link Rules`_ and
`Host Rules`_ apply unchanged beside the group rules.

Group Delivery at the Node
--------------------------

A node decides on the header of a group packet (``op`` GWRITE or GSYNC). When ``dst`` bit
``NodeId`` is set and ``dom_pwr_on`` is high, every word of the packet goes to
``node_ep_rx_flit``. The member with the highest set bit of ``dst`` also removes the packet from
the ring, as for a packet addressed to it. Every other member passes each word to
``ring_out_flit`` in the same cycle as it delivers it, and every other node passes the packet
unchanged. The hop stays one registered cycle on both outputs. A member powered down at the
header passes the packet and delivers nothing, so a packet whose highest member is powered down
returns to the host, which consumes it silently (`Host Group Rules`_). Insertions follow the rules
of `Node`_, and a passing group packet is a passing packet for them.

Endpoint Group Rules
--------------------

Receive
~~~~~~~

The endpoint keeps a group expected sequence number beside the per-destination one. Both are
zero after the endpoint's reset. After its reset the endpoint drops every GWRITE until its first
GSYNC, for the reason given in `Endpoint Link Rules`_. A group request is well formed when its
CRC is good, ``dst`` bit ``DomainId`` is set, and its payload count equals ``len`` for GWRITE and
zero for GSYNC. A
well-formed group request is handled by the rules of the table below, with ``d`` taken as
``(seq - group expected) mod 16``. The per-destination expected value is not changed by a group
request, and the group expected value is not changed by a per-destination request.

.. list-table:: Endpoint group receive rules
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Action
   * - Bad CRC (any packet)
     - NACK queued as in `Endpoint Link Rules`_. It carries both acknowledgements.
   * - Group packet not well formed
     - Dropped, no response.
   * - GWRITE before the first GSYNC since reset
     - Dropped, no response. No register, sequence or session state changes.
   * - GSYNC
     - Group expected becomes ``seq + 1``. STATUS pending.
   * - GWRITE, ``d = 0``
     - Applied word by word as a WRITE from the group stream, group expected incremented.
       STATUS pending once the code is known. ``len = 0`` gives ``RESP_BAD_LEN``.
   * - GWRITE, ``d`` in 8 to 15
     - Duplicate. Not applied. STATUS pending with ``RESP_OK``.
   * - Any group request, ``d`` in 1 to 7
     - Out of sequence. Dropped, no response.

A GWRITE completes in the cycle its code arrives and a GSYNC two cycles after its decision, as the
per-destination requests do, and the group acknowledgement never covers a GWRITE whose code is not
yet known. A GSYNC makes a STATUS pending even before the first SYNC, and it also counts as that
first SYNC for STATUS caused by a status change. A member whose own channel has sent nothing since
its reset therefore reports WAIT_GO and its later status changes without being polled. The host
ignores the per-destination acknowledgement of such a STATUS, because it lies outside an empty
window.

Group Writes to the Registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A GWRITE writes the registers of `Endpoint Registers`_ with the same checks and codes as a WRITE,
with the three exceptions below.

* A START applied from a GWRITE starts a group session. Once its domain is isolated, a group
  session enters WAIT_GO instead of starting the sequencer or the March engine. A START of kind
  REPAIR from a GWRITE is refused with ``RESP_REFUSED``, because every domain has its own repair
  image. A START from a GWRITE that meets the registered abort line is answered with
  ``RESP_OK`` and discarded, so a member that is leaving the group on its own abort path does not
  turn the group's START into a group error (`Group Context`_).
* ``EP_GO`` with bit 0 set, applied from a GWRITE or a WRITE, moves a session in WAIT_GO to RUN
  and starts the sequencer or engine in the next cycle, as the isolation does in a session of one
  domain. In any other state, or with bit 0 clear, it is ignored and answered with ``RESP_OK``.
* The endpoint keeps a group member flag. It is set by an applied GWRITE to ``EP_CFG0`` to
  ``EP_CFG2``, to a mask word or to a setup block word, and cleared by an applied WRITE to any
  of them, by entry to ENDED and by the endpoint's reset. A GWRITE to ``EP_SEED_PUSH`` or
  ``EP_GOLDEN_PUSH`` while the flag is clear is answered with ``RESP_OK`` and not applied, and
  the buffers do not change. This lets a member that has left its group discard the entries
  still on their way to it. The staging registers ``EP_SEED_LO``, ``EP_SEED_HI`` and
  ``EP_GOLDEN_LO`` are written by such a GWRITE as usual, since every push writes them again. A
  group write refused with ``RESP_BUSY`` is not applied and leaves the flag unchanged.

The session states gain WAIT_GO, listed below with the states it connects.

.. list-table:: Group session states
   :header-rows: 1
   :widths: 14 10 76

   * - State
     - Code
     - Behaviour and exit
   * - ISOLATE
     - 1
     - In a group session, ``iso_ep_isolated`` enters WAIT_GO. ``iso_ep_error`` or a stop
       condition enters RESTORE, as in a session of one domain.
   * - WAIT_GO
     - 6
     - The domain stays isolated and the sequencer and March engine are not started, so no
       shift or capture pulse is given and ``dom_scan_en`` stays low. ``dom_clk_en`` keeps its
       outside-test value, as in ISOLATE. An applied GO enters RUN and raises
       ``ep_seq_start_p`` or ``ep_mbist_start_p`` in the next cycle. A stop condition enters
       RESTORE with no engine abort, since no engine was started. The status word changes, so a
       STATUS is pending.

Host Group Rules
----------------

The host serves a sixth request channel, the group channel (channel 5, ``NumChannels`` 6). Its
beats are as in `Request Channels`_, and its command's ``dst`` field is the member mask. A
WRITE to a mask of one to four members is sent as a GWRITE. A mask of one member is a valid
group packet, and that member removes it from the ring as the highest member. A READ, or an
empty mask, is taken with all its beats, not sent, and completed with ``link_error``. The group
channel has a group window of at most 4 requests and a 32-word replay buffer, beside the four
destination windows. Group sequence numbers start at 0 after reset. The host keeps, for each
domain, the newest group acknowledgement that it has counted. The rules below decide everything
else.

* A GSYNC with the request's member mask is sent before the first group request after reset,
  after a group failure, and before a request whose mask names a domain that is not in the
  synchronized mask. The synchronized mask is the mask of the last GSYNC sent. It loses bit
  ``d`` when ``dom_pwr_on[d]`` is low, and it is reduced to the request's mask at every request
  sent without a GSYNC, so a member that was dropped and named again gets a GSYNC first. A mask
  that only drops members needs no GSYNC.
* A GSYNC is a barrier. It is sent only into an empty group window, and nothing more is sent on
  the group channel until it retires. It uses the next group ``seq``.
* The first GSYNC after a group failure, or after ``dom_pwr_on`` of any domain has fallen, leaves
  the host no earlier than ``response_timeout`` cycles after that event. Until then the ring can
  hold an older GSYNC or STATUS of a member, and a reset member's acknowledgement 0 equals
  ``g + 1`` for a GSYNC(15).
* After GSYNC(``g``) is sent, a member's group acknowledgement is counted only once the member
  has reported exactly ``g + 1``, in a STATUS or a NACK. An older acknowledgement held by the
  member from an earlier group is ignored, and a NACK from a member not yet counted resends from
  the GSYNC.
* Each entry holds the mask of its request. An entry is acknowledged by member ``d`` when ``d``'s
  counted acknowledgement has passed the entry's ``seq`` within the window. The oldest entry
  retires when every member of its mask has acknowledged it, one entry per cycle, in order.
* The completion code of a group entry is the most severe trailer code of the STATUS packets
  whose acknowledgement first passed it, one per member.
* NACK(``a``, ``ga``) from a counted member resends the group window from the entry with ``seq``
  ``ga``, as for a destination window. The per-destination acknowledgement ``a`` is handled by
  `Host Rules`_ on its own.
* The response timeout, the attempt limit, the resend order and the failure rules of
  `Host Rules`_ apply to the group window. A group failure completes every outstanding group
  entry with ``link_error``, one per cycle, pulses ``host_regs_group_link_error_p`` once, and
  clears the synchronized mask.
* When ``dom_pwr_on[d]`` is low for a domain ``d`` in the mask of any outstanding group entry, the
  host fails every outstanding group entry with ``link_error`` as in a group failure, without
  the link error pulse.
* A group packet that returns to the host (``op`` GWRITE or GSYNC) is consumed without
  ``host_regs_undeliverable_p``.
* The builder selects round-robin among the six channels. The group channel can take a request
  when its window has fewer than 4 entries, its replay buffer has ``len`` free words, no GSYNC is
  outstanding and no resend is waiting. Group resends take part in the resend round-robin as a
  fifth destination.
* ``host_sched_idle[d]`` is also low while an outstanding group entry, the packet being sent or
  the group channel's command beat with its valid high holds ``d`` in its mask.
  ``host_sched_group_idle`` is high when no group entry is outstanding, no group packet is being
  sent and no group command is offered.
* The safety-test control corrupts a group request when ``inject_op`` is GWRITE or GSYNC and
  ``inject_dst`` equals its member mask.

The rules above leave the cases below open. The host decides them as follows.

* Only a STATUS acknowledges group entries. The group acknowledgement of a NACK makes its member
  counted when it equals ``g + 1`` and sets the point of the resend, but retires nothing, because
  the endpoint sends a NACK ahead of a waiting STATUS and the refusal code in that STATUS would
  otherwise be lost.
* Every NACK carries a group acknowledgement, also one caused by a corrupted request of the
  domain's own stream. The group window takes a NACK only from a domain in the mask of an
  outstanding group entry.
* A group request whose mask names a domain with ``dom_pwr_on`` low is taken with all its beats,
  not sent, and completed with ``link_error``, as a request to a powered-down destination is.
  This request, a READ and an empty mask are failed only once the group window is empty, so
  group completions stay in request order. While the group window is failing its entries, such a
  request is taken at once and fails behind them, which keeps the same order. Each of them takes
  a group ``seq``, so the next group request is preceded by GSYNC.
* A power loss that fails the group window also clears the synchronized mask, as a group failure
  does. No ``host_regs_power_fail_p`` pulse is given for a group entry.
* The quiet time before a GSYNC is counted from the fall of ``dom_pwr_on``, so a domain that
  stays powered down does not hold back groups that leave it out. A fall in the cycle in which
  a GSYNC header is due drops the header with one idle cycle, as for a selection that is no
  longer due. The quiet time before a SYNC is counted from the last cycle of the loss.
* A member that reports ``g + 1`` is counted even when the value is left over from an earlier
  group. This is safe because such an endpoint is in the state that GSYNC(``g``) would have left
  it in.
* The channel round-robin runs over the six channels, and the resend round-robin over
  destinations 0 to 3 and then the group window.
* Bits 10:4 of a response ``addr`` field are not checked by the host.
* A returning group packet to all four members carries ``dst`` 15, the host's own node number,
  and is dropped with the malformed responses, also without ``host_regs_undeliverable_p``.

Group Channel Ports
-------------------

The group channel is index 5 of the host's channel arrays (`Host Ports`_), and ``jlb_top``
connects it to the scheduler's group ports listed below. ``host_sched_group_idle`` and
``host_regs_group_link_error_p`` are host ports.

.. list-table:: Group ports of jlb_sched
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``group_host_req_valid``, ``group_host_req_last``, ``group_host_req_data``
     - out
     - Request beats of the group context
   * - ``host_group_req_ready``
     - in
     - Beat taken
   * - ``host_group_cpl_valid``, ``host_group_cpl``
     - in
     - One completion per group request, in order
   * - ``host_sched_group_idle``
     - in
     - No group entry outstanding, being sent or offered

Group Descriptor
----------------

Byte 7 bits 3:0 of a LOGIC or MEMORY descriptor give the member mask. A mask of zero keeps the
descriptor a session of its one domain. A mask with two to four members makes it a group
descriptor, and its domain field is ignored. A mask with one member is skipped with ERROR for that
member before the power check, so also when that member is powered down, and its domain field is
ignored too, so the launch rule of `Scan Enable Timing`_ is checked on that member only. The other
fields and tables are those of the descriptor's kind.

Group Admission
---------------

The head descriptor is a group descriptor. It is handled by the first matching row of the table
below, and each skip reports its verdict once for every member, in member order.

.. list-table:: Group admission
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Action
   * - Weight times the number of members exceeds ``BUDGET``, a check of `Descriptor`_ or
       `Memory Descriptor`_ fails, or the launch rule of `Admission`_ is broken on any member
     - Skipped with ERROR. A launch-rule skip pulses ``sched_regs_launch_skip_p`` once for the
       descriptor.
   * - A member is powered down when the descriptor reaches the head
     - Skipped as NOT_RUN.
   * - MEMORY, and a member's repair is not loaded while its automatic repair is on and no
       repair request of it is pending
     - Skipped with ERROR.
   * - A group session runs, a member is busy, a member has a repair request pending, or the
       admitted weight plus the weight times the number of members exceeds ``BUDGET``
     - Waits at the head.
   * - Otherwise
     - Admitted. Each member holds the weight, as for its own session.

Group Context
-------------

The group context streams the group session on the group channel. It fetches the descriptor's
mask and tables, or its setup block, once, and sends the requests below in order, each as soon as
its data is present.

.. list-table:: Group session setup
   :header-rows: 1
   :widths: 18 32 50

   * - Step
     - Request
     - Condition
   * - Configuration
     - GWRITE 3 words at ``EP_CFG0``, or 1 word at ``EP_CFG2`` for MEMORY
     - At admission. Every member takes the descriptor's launch mode and chain capture bit.
   * - Mask or setup
     - GWRITE 16 words at ``EP_MASK0`` or ``EP_MEM_SETUP0``
     - All 8 beats received.
   * - Preload
     - GWRITEs of seeds and goldens as in `Setup`_ (LOGIC only)
     - Up to 2 seeds and 2 goldens.
   * - Start
     - GWRITE 1 word at ``EP_CTRL`` with the tag, START and, for MEMORY, both masks
     - Preload done, under the START hold of `Setup`_.
   * - GO
     - GWRITE 1 word at ``EP_GO``
     - Every member still in the group shows the session tag in state WAIT_GO or later, or has
       left.
   * - Refills
     - GWRITEs as in `Credits`_ (LOGIC only)
     - A credit is free at every member still in the group.

The credits of `Credits`_ are counted against the slowest member still in the group: an entry is
free when it is free at every such member, as seen in each member's tagged status words. The
group context sends every request to the mask of the members still in the group, also when only
one member is left. The START completion starts the use of tagged status words for every member,
as in `Status`_.

In a LOGIC group session whose GO reaches every member without a resend, the first shift cycle of
each member that has not left the group lies within three ``clk`` cycles of that of every other
such member, plus the cycles that GO waits in the insertion FIFOs of the nodes between them. GO
waits at a node only behind an insertion of that node's endpoint, at most 6 cycles (`Node`_).

The members' own contexts run in member mode from admission. They fetch and send nothing for the
setup, watch their member's tagged status, poll it after ``STATUS_TIMEOUT``, drain its fail FIFO
into the fail log on the member's own channel, and report its verdict.

A member leaves the group when a tagged status word of it shows ENDED, or when its own context
takes the abort path (a link error or an error code on its own channel). It then drops out of the
credit count, the GO condition and the mask of later group requests, which can leave a mask of
one member. Once no member is left, the group context sends nothing more. A member's own report
is made as for a session of one domain.

The group session ends through the abort path of every member that has no verdict yet, with
ERROR, on any of the following: a group completion with ``link_error`` or a code other than OK, a
read error on the group's mask, seed or golden table or setup block, or ``dom_pwr_on`` low for a
member still in the group. A program abort stops the group context and every member, with ABORT.
On the abort path the group context finishes the beat sequence it has started and sends nothing
more. It is
idle once ``host_sched_group_idle`` is high and every group completion has arrived, and no other
group session is admitted before then. A member's abort line follows `Session Abort Path`_,
and ``host_sched_idle`` of the member counts the group entries (`Host Group Rules`_).

The group context takes its mask, tables or setup block from the queues of the lowest member's
session context, which reads nothing for its own session in member mode. The AXI reads of a group
session are therefore those of one session of the same descriptor, apart from the chain table
reads of the members' drains. Because those queues serve the group, the lowest member's context
returns to idle only once the group context is idle, even when that member has left earlier. Its
weight is released as for any member.

The decisions below complete the rules above. Verification relies on each of them.

* A request formed after a member has left never names it. When one member is left, GO and the
  refills go to a mask of that member alone.
* The abort line of a member that left through its own abort path is released once the group
  entries sent before it left have completed. Each of those entries that reaches the member under
  the line is answered ``RESP_OK``: pushes are discarded by the flush, GO is ignored, and a START
  is discarded. A member that leaves after a group request naming it was formed therefore never
  makes that request a group error. A power loss or a broken link of that member fails
  the group only while such an entry is outstanding.
* When every member has left, the group context sends nothing more and becomes idle once the
  group channel is idle.
* A member shows WAIT_GO or later when its tagged status word is in any state other than IDLE
  and ISOLATE. A member whose isolation failed can therefore count as ready through RESTORE
  before its ENDED arrives, and GO is then ignored by that member.
* GO is a GWRITE of one word at ``EP_GO`` with value 1.
* While the group context sends its configuration or mask or setup block, the START of every
  session context is held, as for another domain in that step, and the group START is held while
  any session context is in that step.
* A member's status timer runs from admission. Polls before the START completion are answered
  and ignored, because status words are used only from that completion on. A tagged word that
  arrives after the group START restarts the timer, as in `Status`_.
* A group descriptor waits at the head while any member has a repair request pending, whatever
  its kind, as the admission table gives.
* An AXI error counts as a group error only on the reads of the group's own mask, seed and golden
  tables or setup block, and never on a member's chain table read (`Chain Drain`_).

Group Registers
---------------

Two registers of `Register Map`_ show the group context and the group channel to software. They
are listed below.

.. list-table:: Group registers
   :header-rows: 1
   :widths: 9 17 7 12 55

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0E0
     - GROUP_STATUS
     - RO
     - 0
     - [0] ACTIVE, the group context is not idle. [3:1] STATE (0 IDLE, 1 SETUP, 2 GO_WAIT, 3
       RUN, 4 ABORT). [7:4] MEMBERS, mask of the admitted group. [11:8] IN_GROUP, members still
       in the group. [23:16] TAG of the group session.
   * - 0x0E4
     - GROUP_LINK_ERRORS
     - RO
     - 0
     - [7:0] group link errors, saturating.

Both registers are read only and, as the other status registers, carry no parity. IN_GROUP reads
zero while the group context is idle, and MEMBERS and TAG keep the values of the last group
session. STATE RUN also covers the wait for the group channel after every member has left. A
group link error also sets ``INT_STATUS.LINK_ERROR``.

Group Protocol Findings
-----------------------

The group rules were model-checked in Murphi before the RTL of the host, node and endpoint link
was changed, with two members, one destination stream and a second group that moves the shared
space. The models and what they leave out are described in the verification document, section
Protocol Model Check. The rules as first written failed in the cases below, and `Endpoint Link
Rules`_, `Host Rules`_, `Endpoint Group Rules`_, `Host Group Rules`_ and `Group Context`_ hold
the fixes.

.. list-table:: Group model findings
   :header-rows: 1
   :widths: 18 46 36

   * - Case
     - Trace
     - Fix
   * - G-1 old GWRITE applied twice after a power loss
     - GSYNC 15 and GWRITE 0 to member 0 are applied and the STATUS is lost, so the timeout
       resends GWRITE 0. ``dom_pwr_on`` of member 0 falls for one cycle while the resent copy is
       still on the ring, and the endpoint leaves reset expecting group seq 0. The copy arrives
       and is applied a second time. A WRITE with ``seq`` 0 meets a reset endpoint the same way.
     - After its reset the endpoint drops every GWRITE until its first GSYNC, and every WRITE
       and READ until its first SYNC.
   * - G-2 old acknowledgement counted after a power loss
     - GSYNC 14 to member 0 is applied, and its STATUS, reporting 15, is still on the ring when
       member 0 loses power, so the group window fails. Another group moves the shared space by
       15, and the new GSYNC 14 is sent at once and lost. The old STATUS reports exactly 14 + 1,
       so member 0 is counted and GSYNC 14 retires. Member 0 expects 0 from its reset, and its
       next STATUS retires GWRITE 15 unapplied. An old GSYNC that reaches a member after it was
       counted fails in the same way.
     - The first GSYNC after a group failure or a power loss, and the first SYNC to a domain
       after its power loss, wait ``response_timeout`` cycles from the event, so the ring holds
       no older packet.
   * - G-3 group of two that loses a member
     - Found while writing the model. In group {0,1} the isolation of domain 1 times out and
       its endpoint reaches ENDED, so it leaves the group. The next refill has a mask of one
       member, which the host completed with ``link_error``, and the group session ended member
       0 with ERROR although it was healthy.
     - The group channel sends masks of one member and fails only an empty mask. The group
       context stops sending when no member is left.

The decisions below were taken while writing the models, and the RTL follows each of them.

* The group channel holds its command, and so its mask, until it is taken. A GSYNC carries the
  mask of the request that waits behind it.
* A NACK whose group acknowledgement is exactly ``g + 1`` starts the count of a member after
  GSYNC(``g``) and acknowledges the GSYNC. NACK never acknowledges a GWRITE, so a GWRITE always
  completes with the codes of STATUS packets.
* A counted member acknowledges only entries whose mask holds it. A member that was dropped from
  the mask stays counted, and its NACK still resends the group window from its group
  acknowledgement, or from the oldest entry when that is outside the window. This costs attempts
  but never applies a request twice.
* A power loss of a domain that is in no outstanding group entry only removes it from the
  synchronized mask.

The host's group window was model-checked cycle by cycle after its RTL was written, with its slot
table, pointers, member acknowledgements, replay buffer and the selection between the group
channel and a destination, as the RTL holds them. That model found no case beyond those above.
The order of a request that is failed unsent while the group window is failing its entries was
left open, and `Host Group Rules`_ gives the host's behaviour.

Group Requests that Meet
------------------------

The cases below meet in the group stream.

.. list-table:: Group requests that meet
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - A GWRITE and a member's own WRITE or READ on the ring at once
     - The two streams are not ordered with each other. Each is applied in its own order. The
       scheduler sends no setup request on a member's channel, so only status polls and fail
       drains meet the group stream.
   * - GO reaches a member still in ISOLATE
     - Ignored with ``RESP_OK``. The group context sends GO only when every member shows
       WAIT_GO or later, so this needs a status word older than the START.
   * - A member's ENDED and a group refill in the same cycle
     - The member leaves at once, and the refill is sent to the mask without it. A refill
       already sent to it is discarded by the member flag rule.
   * - A completion with ``link_error`` or an error code on a member's own channel and a group
       request in the same cycle
     - The member leaves at once through its own abort path, and the request is sent to the
       mask without it. This holds for START and GO as for a refill.
   * - A member's power loss and a group completion in the same cycle
     - The group session takes the abort path with ERROR for every member without a verdict.
   * - An abort and the GO condition in the same cycle
     - The abort wins. GO is not sent.
   * - Two group requests with different masks in the window
     - Each retires when every member of its own mask has acknowledged it.
   * - A GWRITE and a WRITE complete between two STATUS headers
     - One STATUS carries both acknowledgements, and its code is the most severe of the two.
   * - A duplicate GWRITE after a STATUS lost with a refusal code
     - The duplicate is acknowledged with ``RESP_OK``, so the group entry completes with OK.
       The refused word was not applied, and the member's own status word shows what followed
       (an overflow during a session ends it with ERROR).
   * - GO and a stop condition in the same cycle in WAIT_GO
     - The stop condition wins. RESTORE is entered and GO is ignored.
   * - An abort in WAIT_GO
     - RESTORE, then ENDED with ABORT. No shift pulse is given and the domain returns to function
       through the normal reset path.

Transition Faults
=================

Fault Model
-----------

The transition faults of the LOS and LOC acceptance tests are defined on the netlist of the
testbench plant. The reference model and the testbench plant apply the one rule of this
section. A transition fault on net ``n`` is slow-to-rise (STR) or slow-to-fall (STF). ``d_n(k)``
is the value that the driver of ``n`` gives in ``clk`` cycle ``k``, computed from the plant
state and the plant inputs of that cycle, and the fan-in of ``n`` never contains ``n``. The plant
state changes only at active edges, an active edge being the edge at the end of a cycle in which
``dom_clk_en`` was 1. At the active edge that ends cycle ``k``, the readers of ``n`` see the
value given below.

.. list-table:: Value of a faulty net at an active edge
   :header-rows: 1
   :widths: 16 42 42

   * - Fault
     - Previous active edge ended cycle ``k-1``
     - Otherwise
   * - STR
     - ``d_n(k) AND d_n(k-1)``
     - ``d_n(k)``
   * - STF
     - ``d_n(k) OR d_n(k-1)``
     - ``d_n(k)``

``d_n(k-1)`` is the driver value computed for the evaluation at that previous active edge. The
rule is applied at every active edge, in shift cycles too. The testbench plant keeps, for the
faulty net, the driver value of its previous evaluation and the ``clk`` cycle number of that
evaluation, so it needs the ungated ``clk`` or an equivalent cycle count. Because only functional
nets are sampled (`Fault Sample`_), the delay reaches a flop only at an edge with scan enable low
that follows an active edge by one cycle. In LOS this is the capture edge. In LOC it is the
capture edge and, when ``D + S`` is 1, also the launch edge after the last shift pulse.

Fault Frames
------------

The model simulates each pattern with kyupy in the frames below, with the inputs of each cycle
(scan enable and scan-in included) and the random inputs at zero. The loaded pattern of pattern
``p`` is the plant state after the ``L``-th shift pulse of phase ``p``. Flop ``f[i]`` of a chain
is numbered from the scan-in end, so ``f[0]`` takes the scan-in and ``f[L-1]`` drives the
scan-out.

.. list-table:: Frames per pattern
   :header-rows: 1
   :widths: 18 82

   * - Mode
     - Frames and response
   * - LOS
     - ``V2`` is the loaded pattern, the state after the launch edge. ``V1`` is the state before
       the launch edge, the loaded pattern shifted by one less: ``V1[i] = V2[i+1]`` for
       ``i < L-1`` in every chain, and ``V1[L-1]`` holds ``f[0]`` of the previous captured state
       of the faulty machine, or of the plant state before the session for ``p = 0``. The
       response is one functional capture from ``V2``, with ``n`` shown by the rule against
       ``d_n(V1)``.
   * - LOC, ``D + S`` above 1
     - ``V1`` is the loaded pattern. The launch from ``V1`` has no delay, because the previous
       active edge is two or more cycles earlier. The capture from ``V2``, the launch result,
       shows ``n`` by the rule against ``d_n(V1)``.
   * - LOC, ``D + S`` of 1
     - As above, and ``V0`` is the state before the last shift edge, built from the loaded
       pattern as ``V1`` is in LOS. The launch shows ``n`` by the rule against ``d_n(V0)``.

Each fault's patterns are simulated in order on the faulty machine, because ``V1`` (or ``V0``)
holds the faulty machine's own capture of the pattern before. The fault-free signature depends
only on the loaded patterns, with one functional capture of the loaded state per pattern in LOS
and two in LOC.

Plant State before a Session
----------------------------

The plant is clocked in function until the lead-in of the session, during isolation and while a
group member waits for GO. Its state before the session is therefore defined as its state in the
first cycle of the lead-in, the first cycle of the session with ``dom_clk_en`` low. A transition
case gives this state. The testbench sets the plant to it in that cycle, before the first shift
edge, and the model uses it for pattern 0.

Fault Sample
------------

Transition faults are sampled among the gate output nets of the plant netlist that are not flop
D or Q nets (the chain path) and are not in the transitive fan-out of a primary input
(``scan_en``, every ``scan_in`` and every ``random_in``). This leaves out the scan multiplexers
and the scan path, the whole fan-out of scan enable, because synthesis can merge a scan
multiplexer into other gates, and the logic fed by the random inputs of the X-prone slices.

Because synthesis merges most scan multiplexers of the plant into its logic, a functional net can
still reach a flop's next state in a shift cycle through a merged gate. Its delay would then
change the shifted data, which the fault frames above leave out. Such nets are left out too: a
net is dropped when inverting it changes the next state of any flop with ``scan_en`` high, for any
of 512 random plant states and inputs. The test is a simulation, so a net that disturbs only
rarer states can remain in the sample. A sample of ``2N`` faults has ``N`` of each direction.

Failing-Chain Capture
=====================

A diagnosis session names its failing windows, but the compactor hides which chains failed. A
LOGIC session with chain capture on also gives, for every failing window, a 512-bit failing-chain
vector in which bit ``c`` is set when the parity of chain ``c`` over the window differs from the
fault-free one. The compare unit keeps the parity of every chain's observed unload bits per window
and, when the window fails, places it in a chain buffer beside the fail FIFO. The session context
reads it with the fail entry, XORs it with the fault-free parity that it reads from a chain table
in memory, and pushes the vector with the entry to a chain log in the register block, where
software reads it beside the fail log. The ring protocol does not change, and ``jlb_top`` has no
new port. With chain capture off, every unit behaves as the chapters before describe.

Chain Capture Ports
-------------------

The internal ports below are added. ``jlb_domain`` connects the ``cmp_ep_*`` outputs of
``jlb_dp`` to ``jlb_ep``, and ``jlb_top`` connects ``sched_regs_chain``. The session
configuration ``ep_dp_cfg`` (``session_cfg_t``) gains ``chain_capture``, which the sequencer and
the compare unit take at ``ep_seq_start_p`` with the other fields. The existing
``ep_cmp_fail_remove_p`` and ``ep_cmp_fail_remove_index`` remove the chain buffer entry with its
fail entry (`Chain Snapshot and Buffer`_).

.. list-table:: Chain capture ports
   :header-rows: 1
   :widths: 26 18 10 46

   * - Port
     - From, to
     - Width
     - Meaning
   * - ``cmp_ep_fail_head_chain``
     - ``jlb_dp``, ``jlb_ep``
     - 1
     - The fail FIFO head is valid and has a chain vector.
   * - ``cmp_ep_chain_head``
     - ``jlb_dp``, ``jlb_ep``
     - 512
     - Vector of the chain buffer head, zero when the buffer is empty.
   * - ``cmp_ep_chain_count``
     - ``jlb_dp``, ``jlb_ep``
     - 2
     - Entries in the chain buffer, 0 to 2.
   * - ``cmp_seq_chain_count``
     - ``jlb_cmp``, ``jlb_seq``
     - 2
     - The same count, inside ``jlb_dp``, for `Chain Buffer Waits`_.
   * - ``sched_regs_chain``
     - ``jlb_sched``, ``jlb_regs``
     - 512
     - Failing-chain vector of the entry on ``sched_regs_fail``. Valid in the cycle of
       ``sched_regs_fail_valid_p`` when ``sched_regs_fail.chain`` is 1.

Chain Table
-----------

Chain capture is turned on by byte 5 bit 7 of a LOGIC descriptor, and bytes 40 to 43 give the
chain table address (`Descriptor`_). The address is 64-byte aligned, because its bits 5:0 are
ignored. The table holds one 64-byte entry for each window of the session, ``ceil(P/W)`` entries
in all, and entry ``w`` is at the table address plus ``64*w``.

Bit ``c`` of an entry is bit ``c mod 8`` of byte ``c/8``, so 64-bit beat ``k`` holds chains
``64k`` to ``64k+63``. It is the fault-free parity of chain ``c`` in window ``w``, computed by the
rule of `Chain Parity`_. A chain under the static mask has parity 0. The scheduler reads an entry
only when it drains a fail entry of that window with the chain flag (`Chain Drain`_), so a session
whose windows all pass reads nothing of its table.

Chain Capture Configuration
---------------------------

``EP_CFG0`` bit 23 (``chain_capture``) turns chain capture on for the LOGIC sessions that start
while it is set. A write of it is refused with ``RESP_BUSY`` while a session is active, like the
rest of the register, and it has no effect in MEMORY and REPAIR sessions. The session context and
the group context write it from the descriptor with the rest of ``EP_CFG0`` (`Setup`_, `Group
Context`_). A START has no check of its own for chain capture.

Chain Parity
------------

In a LOGIC session with chain capture on, the compare unit keeps a 512-bit chain parity register.
At every unload pulse, which is every shift pulse of shift phases 1 to ``P`` and in LOS includes
the launch pulse, bit ``c`` takes the XOR of its value and the scan-out bit of chain ``c`` when the
chain is observed in that pulse (`Masking`_). A bit under the static mask or the X-mask does not
enter the parity, so the parity covers exactly the bits that the compactor sees. The register is
updated in the MISR update slot of the pulse (`Compare Pipeline`_).

The first unload pulse of each window, which is the first of the session and the first after
every window end, loads the register with the observed bits of that pulse instead. The parity is
therefore kept per window in both window modes, also when the MISR runs on in cumulative mode.
The restart needs no added cycle. It holds at every ``L``, ``D`` and ``S``, also in LOS with ``S``
of 0, where the last unload pulse of one window and the first of the next are two cycles apart.

At the unload pulse that ends a window, the parity including that pulse is copied to the chain
snapshot, at the edge that writes the signature snapshot (`Windows and Compare`_). The chain
snapshot is freed with the signature snapshot at the window compare. What the bit of a chain in
the resulting vector shows is listed below.

.. list-table:: Vector bit of a chain in a failing window
   :header-rows: 1
   :widths: 55 45

   * - Chain in the window
     - Vector bit
   * - Odd number of error bits among its observed bits
     - 1
   * - Even number of error bits, or none
     - 0. An even number of errors is not seen.
   * - Static mask set, or X-masked in every unload pulse of the window
     - 0
   * - X-prone chain that is observed
     - Follows its random data

In cumulative mode every window after the first failing one normally fails too, because the MISR
carries the error on. Each of those windows still gets the vector of its own window, so a later
vector can be zero while its window fails. A window whose signature compares equal gets no
vector. With chain capture off, the parity register and the chain snapshot hold their values.

Chain Snapshot and Buffer
-------------------------

The compare unit holds a 2-entry chain buffer beside the 8-entry fail FIFO. When a window compare
of a chain capture session fails, the fail entry is pushed with its chain flag set and the chain
snapshot is pushed to the chain buffer, at the end of the same cycle. Every fail entry of a chain
capture session has the flag, so the fail FIFO and the chain buffer hold the same windows in the
same order. In a session with chain capture off the flag is 0 and nothing is pushed to the chain
buffer.

A fail remove (``EP_FAIL_REMOVE`` naming the head's index) removes the fail FIFO head and, when
the head's flag is set, the chain buffer head in the same cycle. A remove with any other index
removes neither. ``cmp_ep_fail_head_chain`` and ``cmp_ep_chain_head`` show the new head from the
next cycle.

In a chain capture session a window compare (the golden pop) is not made in a cycle in which the
chain buffer holds 2 entries, whatever its result would be. A remove in the same cycle does not
count as room, so the compare is made in a later cycle. The fail FIFO therefore holds at most 2
entries in a chain capture session and never overflows, and ``fail_overflow`` stays 0. While a
compare waits for room, ``cmp_ep_idle`` is low. The hold of a boundary STATUS ends after its 15
cycles, as when the golden entry is missing (`Status Word`_).

Chain Buffer Waits
------------------

The snapshot condition of `Waits`_ lets a window-ending shift phase start while one older window
waits for its compare, when that window's golden entry is present. In a chain capture session the
phase also needs the chain buffer to hold fewer than 2 entries, as the sequencer sees them on
``cmp_seq_chain_count``. Otherwise the phase waits after the trailing settle, with ``dom_clk_en``
low, ``dom_scan_en`` high and ``seq_ep_stall`` high, as any other wait. No snapshot is therefore
written while an older one waits, every failing window of the session gets its vector, and the
signatures, the plant and the verdict are those of the same session without the wait. The rule is
the same in both launch modes. With chain capture off the waits are those of `Waits`_.

When the compare of the last window waits for room, the endpoint stays in DRAIN until an entry
has been removed, so the ``T_drain`` term of `In-Run Test Time`_ holds only when the chain buffer
has room at the end of the session.

The sequencer start (``ep_seq_start_p``) of every LOGIC session empties the chain buffer with the
fail FIFO, whether or not chain capture is on, so no vector outlives its session. An abort leaves
the entries in place, and they can be read and removed until the next sequencer start. The chain
fields of the endpoint read zero from an accepted START until the sequencer is started
(`Endpoint Chain Registers`_).

Endpoint Chain Registers
------------------------

The endpoint shows the chain buffer in the fields of `Endpoint Registers`_ listed below. They are
ordinary registers, so the scheduler and a tester with ring access (`Ring Access`_) read them
alike, and a read has no side effect. A READ of 4 words at each of 0x070, 0x074, 0x078 and 0x07C
returns the whole vector in four READs, and a tester reads it one word per ring access. The
vector of an entry stays in place until the entry is removed, so every READ between the head READ
and the remove returns the same vector.

.. list-table:: Endpoint chain fields
   :header-rows: 1
   :widths: 26 36 38

   * - Field
     - Shows
     - Reads zero
   * - ``EP_FAIL_HEAD0.chain``
     - The fail FIFO head has a chain vector.
     - For a memory entry, when the fail FIFO is empty, and from an accepted START until the
       sequencer is started.
   * - ``EP_CHAIN0`` to ``EP_CHAIN15``
     - Chain vector of the fail FIFO head.
     - When the head has none, when the fail FIFO is empty, when the fail read registers serve the
       memory fail FIFO (`Endpoint Additions`_), and from an accepted START until the sequencer
       is started.
   * - ``EP_BUFFERS.chain_count``
     - Entries in the chain buffer, 0 to 2.
     - From an accepted START until the sequencer is started.

MEMORY and REPAIR sessions do not start the sequencer, so these fields read zero during and after
them until a LOGIC session has started its sequencer. A write to ``EP_CHAIN0`` to ``EP_CHAIN15`` is
answered with ``RESP_BAD_ADDR``, as for every read-only register.

Chain Drain
-----------

A session context drains a fail entry without the chain flag as `Fail Drain`_ gives. When the head
READ returns a valid entry with ``EP_FAIL_HEAD0[28]`` set, the context completes the entry in the
steps below, in every session context and also in member mode. The table read and the chain READs
overlap, and the order in which the table beats and the RDATA arrive is free.

.. list-table:: Drain of an entry with the chain flag
   :header-rows: 1
   :widths: 14 40 46

   * - Step
     - Request
     - Condition and order
   * - Head READ
     - READ 4 words at ``EP_FAIL_HEAD0``
     - As in `Fail Drain`_.
   * - Table read
     - One AXI burst of 8 beats at ``{chain address[31:6], 6'b0} + 64 * window_index``, which
       never crosses 4 KB
     - After the head READ has completed with the flag set. The context's seed and golden
       requests go ahead of it, also those it makes for a group.
   * - Chain READs
     - Four READs of 4 words, at ``EP_CHAIN0``, ``EP_CHAIN4``, ``EP_CHAIN8`` and ``EP_CHAIN12``
       in that order
     - After the head READ has completed with the flag set. Each READ is a barrier at the host
       (`Host Rules`_), so each follows the RDATA of the one before. Pushes go first, as for
       every drain request (`Credits`_).
   * - Push
     - The entry with ``chain`` 1 on ``sched_regs_fail`` and its vector on ``sched_regs_chain``
     - All 8 beats and all 4 READ completions are in.
   * - Remove
     - WRITE 1 word at ``EP_FAIL_REMOVE`` with the entry's index
     - After the push.

Bit ``c`` of the vector is bit ``c`` of the table entry XOR bit ``c mod 32`` of chain register
``c/32``, so it is set when the parity of chain ``c`` differs from the fault-free one. A vector
can be zero. After the remove the context reads again or waits as in `Fail Drain`_. The context
builds the vector in its 512-bit mask buffer, which is free once the mask WRITE has been sent. In
a group session each member's context drains its own member on the member's channel with the
group descriptor's chain table.

The errors and aborts of a drain are handled as listed below.

.. list-table:: Errors and aborts in a chain drain
   :header-rows: 1
   :widths: 38 62

   * - Event
     - Outcome
   * - CRC error on a chain READ or its RDATA, or RDATA lost
     - Resent by the host like any READ (`Host Rules`_). The entry is logged once, with its
       vector.
   * - ``link_error`` or a code other than ``RESP_OK`` on a chain READ, before the tagged ENDED
     - The session takes the abort path with ERROR (`Session Abort Path`_). Nothing is pushed.
   * - The same after the tagged ENDED
     - The drain stops with nothing pushed, and the session is reported with the verdict of its
       ENDED word.
   * - An error response on any beat of the table read
     - No verdict changes and no session ends, in a group session neither. Each error beat is
       counted in ``AXI_ERRORS.ERROR``. Once the 8 beats and the 4 completions are in, the entry
       is pushed with ``chain`` 0, its vector dropped, and removed, and the drain goes on.
   * - Program abort or the abort path during the drain
     - The drain stops with nothing pushed, and the entry stays in the endpoint. Table beats still
       owed are received and discarded (`Data Left Over`_), so they never reach a later session.
       A session whose tagged ENDED was taken keeps its verdict (`Program Abort`_).
   * - Power loss of the domain during the drain
     - The host fails the outstanding requests with ``link_error`` (`Status, Power and Safety
       Test`_), and the ``link_error`` rows of this table apply.

Register Chain Log
------------------

The register block keeps a chain log of 4 vectors of 512 bits beside the 16-entry fail log of
`Register Fail Log`_, in the order of their entries. One decision in the cycle in which an entry
arrives takes the entry and its vector, as listed below. Room in the fail log includes a
``FAIL_POP`` in the same cycle, and room in the chain log includes a ``FAIL_POP`` in the same cycle
of a head with CHAIN set.

.. list-table:: Entry arriving at the register block
   :header-rows: 1
   :widths: 16 14 14 56

   * - Entry
     - Fail log
     - Chain log
     - Outcome
   * - ``chain`` 0
     - Room
     - Any
     - Logged with CHAIN 0.
   * - ``chain`` 1
     - Room
     - Room
     - Logged with CHAIN 1, and its vector is kept.
   * - ``chain`` 1
     - Room
     - Full
     - Logged with CHAIN 0, and its vector is dropped. ``CHAIN_STATUS.OVERFLOW`` and
       ``INT_STATUS.CHAIN_OVERFLOW`` are set.
   * - Any
     - Full
     - Any
     - The entry and its vector are dropped, and the fail log's OVERFLOW is set.
       ``CHAIN_STATUS.OVERFLOW`` does not change.

The stored flag records the decision, so a vector never outlives its entry and never moves to
another entry. ``CHAIN_STATUS.OVERFLOW`` stays set until the chain log has been emptied, as the
fail log's OVERFLOW does. A session never waits for software, and a dropped vector raises no
alarm. ``FAIL_LOG0[28]``, ``CHAIN_LOG0`` to ``CHAIN_LOG15``, ``CHAIN_STATUS`` and bit 8 of the
interrupt registers are given in `Register Map`_. ``INT_ENABLE`` keeps its parity as REG 12, and
its bit 8 is covered by the parity bit of byte 1 (`Parity`_).

Abort while No Program Runs
---------------------------

A tester can start a chain capture session through ring access while no program runs. The session
waits like any other while its chain buffer is full, so a tester that stops removing entries
would keep its domain isolated with the clocks off. ``abort_req`` high or a write of 1 to
``CTRL.SW_ABORT`` while no program runs (program state IDLE or END) therefore raises the abort
line of every endpoint that is busy (``ep_sched_idle`` low) with a session that the scheduler did
not admit. The line stays high until that endpoint and its channel are idle, as the lines of CLEAN
do (`Program States`_). The rule holds for every kind of session that a tester starts, a repair
among them. A repair session admitted by the scheduler outside a program is not touched and keeps
the rules of `Repair Requests`_.

The endpoint ends the session with the tester's tag and ABORT, and the domain returns to function
through reset and release. No fault collector event and no ``VERDICT`` update are given, because
the scheduler did not admit the session, and ``STATUS.BUSY`` and ``STATUS.ABORTING`` stay low.
While ``abort_req`` stays high, a session that becomes busy later is aborted in the same way. A
trigger that starts a program while such a line is high finds the endpoint busy in CLEAN, which
keeps the line until the endpoint and its channel are idle.

Chain Capture Budgets
---------------------

The cost of chain capture at the ports is listed below.

.. list-table:: Chain capture cost
   :header-rows: 1
   :widths: 24 30 18 28

   * - Case
     - Ring
     - AXI
     - Pattern time
   * - A window that passes
     - Nothing
     - Nothing
     - Nothing
   * - A window that fails
     - Four READs added to its drain, 8 request words and 24 response words
     - One burst of 8 beats
     - Nothing while the chain buffer has room
   * - More failing windows than the drain removes
     - As above, per window
     - As above, per window
     - Waits of `Chain Buffer Waits`_

A fault-free session with chain capture on therefore has the ring traffic, AXI reads, pattern
times and signatures of the same session with chain capture off. Once the chain buffer is full, a
session runs at the pace of the drain, one failing window for each entry removed. The drain of an
entry takes the round trip of its head READ, the table read overlapped with the four chain READs,
and the remove. In cumulative mode every window after the first failing one normally fails, so
such a session runs at the pace of the drain to its end.

Chain Capture Requests that Meet
--------------------------------

The cases below meet in chain capture sessions. Every case not listed here is as in a session
with chain capture off.

.. list-table:: Chain capture requests that meet
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - A fail remove and a window compare in one cycle
     - Both are applied. The pushed fail entry and chain buffer entry go behind the entries that
       remain, so the two stay paired. When the chain buffer held 2 entries before the remove, the
       compare is made in a later cycle (`Chain Snapshot and Buffer`_).
   * - A fail remove with an index other than the head's
     - Ignored. The fail FIFO and the chain buffer do not change.
   * - A push and a pop of the chain log in one cycle
     - Both are applied. The pop counts as room, so a vector that arrives while the log holds 4
       is kept, LEVEL stays 4 and OVERFLOW is not set.
   * - ``FAIL_POP`` of a head with CHAIN set and an arriving entry with ``chain`` 1 in one cycle
     - Both are applied. The head leaves with its vector, and the arriving entry is logged with
       CHAIN 1 and its vector, also when both logs were full.
   * - ``FAIL_POP`` of a head with CHAIN clear and an arriving entry with ``chain`` 1 while the
       chain log is full
     - The entry is logged with CHAIN 0, its vector is dropped and ``CHAIN_STATUS.OVERFLOW`` is
       set.
   * - An entry with ``chain`` 1 arrives while the fail log is full and nothing is popped
     - The entry and its vector are dropped and the fail log's OVERFLOW is set. The vectors in the
       chain log keep their entries.
   * - Entries with ``chain`` 1 from several domains in one cycle
     - Passed on one per cycle in domain order (`Reporting`_), each with its own vector.
   * - An abort and a chain READ in flight
     - The READ completes or fails at the host, and nothing is pushed for the entry. The entry
       stays in the endpoint until the next sequencer start. The verdict is ABORT, or ERROR for
       an error cause (`Session Abort Path`_).
   * - An abort while the sequencer waits for chain buffer room
     - As any abort (`Abort and Forced Clock`_). The verdict is ABORT, the domain is reset and
       released, and the entries stay in the endpoint until the next sequencer start.
   * - A chain capture session after an aborted one on the same domain
     - The sequencer start empties the fail FIFO and the chain buffer, so every entry and vector
       of the new session is its own.
   * - A reset of one domain (power loss) in mid drain
     - Before the tagged ENDED, the session takes the abort path with ERROR and nothing is pushed
       (`Chain Drain`_). After it, the drain stops and the session keeps its verdict. The
       endpoint's reset empties the fail FIFO and the chain buffer, and table beats still owed
       are discarded.
   * - A JTAG read of the chain registers during a drain
     - Ring access is refused while a program runs, and a domain is admitted only when its
       channel, external requests included, is idle, so a tester's READ never meets a drain of
       the scheduler. At any other time the order of a tester's READ and a push or remove at the
       endpoint is free, and the READ changes nothing.
   * - ``EP_CFG0`` write of ``chain_capture`` during a session
     - ``RESP_BUSY``, not applied. The session runs on with the setting its START took.
   * - MEMORY or REPAIR START while ``EP_CFG0`` has ``chain_capture`` set
     - Accepted as usual, and the bit is ignored.
   * - ``rst_n`` in mid chain capture session
     - As in `Resets`_. No fault collector event is given for the session, and the isolated
       domain is reset and then released. The fail FIFO, the chain buffer, the fail log, the
       chain log and ``CHAIN_STATUS`` return to their reset values, and table beats still owed are
       received and discarded (`Memory Reads after rst_n`_). An APB access in the first cycle
       after the release is served after at most two wait cycles.
   * - ``por_n`` in mid chain capture session
     - As in `Resets`_, and as for ``rst_n`` above. Every output takes its reset value at the
       assertion, ``dom_iso_req`` included. A table read still outstanding falls under the rule
       of `Memory Reads after rst_n`_ for reads outstanding at ``por_n``. An APB access in the
       first cycle after the release is served after at most two wait cycles.
   * - ``trst_n`` in mid chain capture session
     - A session started by the scheduler runs on, and its drain is not affected. A session
       started by the tester is aborted by the relock (`Across Units`_), and its entries stay in
       the endpoint until the next sequencer start. The tester must unlock again before its next
       ring access.

Requests that Meet
==================

This chapter gives the outcome, or states that the order is free, wherever two requests or
events meet on one address, buffer, handshake or register. Resets that meet a transfer are
covered in `Resets`_, `Isolation Resets`_, `Unlock Resets`_ and `Clock Crossing Resets`_. The
cases of memory, repair, group and chain capture sessions are given in `Memory and Repair Requests
that Meet`_, `Group Requests that Meet`_ and `Chain Capture Requests that Meet`_.

Across Units
------------

The cases below involve more than one unit.

.. list-table:: Requests that meet across units
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Abort against a START in flight
     - The endpoint registers the abort line once. A START applied while the registered line
       is high is refused with ``RESP_REFUSED`` (from a GWRITE it is answered ``RESP_OK`` and
       discarded), and the domain is never isolated. A START
       applied before it is accepted, and the abort then stops the session from ISOLATE (after
       isolation completes) or later, with verdict ABORT. Which of the two happens depends on
       ring timing. In both cases the scheduler reports ABORT once the endpoint and the channel
       are idle, never PASS.
   * - External ring access while a program runs
     - Refused by ``jlb_auth`` with no ring traffic. The tester reads the refusal in the next
       RING_ACCESS capture. Requests are accepted again once the program has ended.
   * - Unlock attempt during a session
     - Processed as at any other time, and a match unlocks access. Every ring request stays
       refused until the program has ended, so the tester cannot disturb the running sessions.
   * - Tester session found busy at program start, or left busy at relock or at an abort while
       no program runs
     - The scheduler raises the abort line of that endpoint and admits no descriptor for it
       until the endpoint and the host are idle. A relock while no program runs aborts the
       session the same way, and so does an abort (`Abort while No Program Runs`_). The
       endpoint ends it with the tester's tag and ABORT, the domain
       is reset and released, and nothing is reported to the fault collector.
   * - Channel ``d`` and channel 4 both have a request for domain ``d``
     - Round-robin over the channels decides. Both are applied in the order sent, and each gets
       its own completion.

Ring Host and Nodes
-------------------

The cases below meet in the ring host or at a node.

.. list-table:: Requests that meet in the ring
   :header-rows: 1
   :widths: 42 58

   * - Case
     - Outcome
   * - Several channels ready in the same cycle
     - Round-robin starting after the channel last served.
   * - Resend waiting and a new request ready
     - The resend goes first, for every destination.
   * - Resends waiting on two destinations
     - Round-robin over the destinations.
   * - Request for a destination with an outstanding SYNC
     - Waits until the SYNC retires.
   * - Request for a destination with an outstanding READ
     - Waits until the READ's RDATA arrives.
   * - Request while the destination needs SYNC
     - The SYNC is sent first, when the window is empty, then the request.
   * - Second channel 4 request while one is outstanding
     - Not taken until the first completes.
   * - NACK and response timeout in the same cycle
     - One resend, starting at the NACK's ``seq``.
   * - NACK while a resend is in progress
     - The resend restarts from the NACK's ``seq``.
   * - STATUS for entries and a resend of those entries in progress
     - The entries retire and the resend skips them.
   * - Power loss while requests are outstanding or being sent
     - All fail with ``link_error``. A packet being sent is finished.
   * - ``inject_arm`` while a resend to the same destination and op is due
     - The first matching packet sent is corrupted, first send or resend.
   * - Two completions for one channel in one cycle
     - Cannot occur.
   * - Endpoint offers a response while a packet passes the node
     - The response waits for the end of that packet.
   * - Two responses waiting at one node
     - The second waits until the FIFO has drained.
   * - Duplicate RDATA after its READ retired
     - Ignored.

Endpoint
--------

The cases below meet on an endpoint register, buffer or the transmit queue.

.. list-table:: Requests that meet at the endpoint
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Push to a full seed or golden buffer
     - ``RESP_OVERFLOW``, entry not applied. In an active session the session ends with ERROR.
   * - Push and datapath pop of a full buffer in the same cycle
     - The pop is applied and the push is refused with ``RESP_OVERFLOW``.
   * - Push in the cycle the session ends, or while the abort line is high
     - Answered ``RESP_OK`` and discarded by the flush.
   * - START while a session is active
     - ``RESP_BUSY``. Tag, verdict, counts and buffers are unchanged, and the running session
       is not affected.
   * - START while the abort line is high
     - From a WRITE, ``RESP_REFUSED``, also when a session is active. From a GWRITE,
       ``RESP_OK``, and the START is discarded.
   * - Configuration or mask write during a session
     - ``RESP_BUSY``, not applied, buffers unchanged.
   * - Configuration or mask write while idle or ended
     - Applied, both buffers emptied, state and verdict unchanged.
   * - READ and a session update of the same counter in one cycle
     - The READ returns the value before the update. The update is seen by the next READ and by
       the next STATUS.
   * - Fail FIFO remove with an index other than the head's
     - Ignored by the compare unit, answered ``RESP_OK``. A resent remove is therefore harmless.
   * - Fail log push and remove in one cycle
     - Both applied. The push sees the count before the remove.
   * - STATUS request in the cycle a STATUS header leaves
     - A second STATUS is made pending.
   * - Slot becomes ready while a STATUS is offered and not yet popped
     - The slot is offered instead. The STATUS waits.

Programs and Sessions
---------------------

The cases below meet in the scheduler.

.. list-table:: Requests that meet in the scheduler
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Software start while a program runs, while ``TRIG_EN.SW`` is 0, or while ``abort_req``
       is high
     - Refused. ``STATUS.START_REFUSED`` and ``INT_STATUS.START_REFUSED`` read as set from 8
       cycles after the end of the refused ``CTRL`` write. A running program is not affected.
       No counter of refused starts is kept.
   * - Software start in the same cycle as another trigger while idle
     - The other trigger starts its program. The software start is refused.
   * - Key-on during a key-off program
     - The key-off program is aborted (result ABORTED). When it has ended, the key-on program
       starts if ``TRIG_EN.KEY_ON`` is set and ``abort_req`` is low.
   * - Key-on during a software, timer or key-on program, key-off during any program
     - Ignored.
   * - Timer trigger while a program runs, while ``abort_req`` is high, or in the same cycle as
       a key trigger while idle
     - No program starts. ``OVERRUN`` is incremented and the ``OVERRUN`` interrupt is set.
   * - Abort while no program runs
     - Ends every session that the scheduler did not admit (`Abort while No Program Runs`_), and
       no repair session that it admitted. Nothing is reported.
   * - Abort after a tagged ENDED, during the fail drain
     - The tagged verdict is reported. The drain stops.
   * - Tagged ENDED in the same cycle as a session error or a program abort
     - The abort path is taken (ERROR or ABORT).
   * - Power loss during a session
     - ERROR through the abort path.
   * - Write of ``BUDGET`` during a session
     - Used from the next admission. A running session is never stopped.
   * - Write of ``HS_TIMEOUT`` during a session
     - Used by the next admitted session.
   * - Write of ``STATUS_TIMEOUT`` or ``TIMER_PERIOD`` during a program
     - ``TIMER_PERIOD`` is used from the next cycle and ``STATUS_TIMEOUT`` from the second
       cycle.
   * - Write of ``TRIG_EN`` or a base register during a program
     - Used by the next trigger.
   * - Two sessions end in the same cycle
     - Reported in consecutive cycles, domain order first.

Register Block
--------------

The outcome when an APB write and a hardware update meet in one cycle is given below.

.. list-table:: Requests that meet in the register block
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - APB write of ``INJECT`` byte 0 and ``host_regs_inject_done_p``
     - The written value is kept.
   * - APB write of ``INJECT`` other bytes and ``host_regs_inject_done_p``
     - Both take effect.
   * - ``INT_CLEAR`` or ``ALARM_CLEAR`` and an event of the same bit
     - The bit stays set.
   * - ``CTRL.CLEAR_REFUSED`` and a refused start
     - ``START_REFUSED`` stays set.
   * - ``FAIL_POP`` and a new entry
     - Both take effect. A new entry that finds the log full is kept when an entry is removed in
       the same cycle.
   * - ``PARITY_TEST`` flip and a hardware update of the same register
     - The flip applies to the new parity.

Launch Modes
------------

The cases below meet in LOS sessions and in the launch rule. Every case not listed here is as in
LOC.

.. list-table:: Requests that meet in launch modes
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - ``EP_CFG0`` write during a session, the launch mode included
     - ``RESP_BUSY``, not applied, buffers unchanged. The session runs on in the mode its START
       took, so the mode never changes during a session.
   * - ``EP_CFG0`` write that changes the mode while idle or ended
     - Applied as any configuration write. The next accepted START runs in the new mode.
   * - A LOS session after a LOC session on one domain, and a LOC session after it
     - Each session runs in the mode of ``EP_CFG0`` at its START. Verdicts and signatures equal
       the model's, each from the plant state of `Plant State before a Session`_.
   * - Abort in the launch cycle or in the capture cycle
     - As any abort (`Abort and Forced Clock`_). In the next cycle ``dom_clk_en`` is high,
       ``dom_scan_en`` low and ``seq_ep_busy`` low, and the launch pulse of a launch cycle with
       the abort high is not passed on as an unload slot. The verdict is ABORT, the domain is
       reset and released, and PASS is never reported.
   * - A late seed in LOS
     - The wait comes after the trailing settle, with ``dom_clk_en`` low and ``dom_scan_en``
       high. The signature and the verdict are those of the session without the wait.
   * - A window that ends on the last pattern in LOS
     - As in LOC. The last window ends at pattern ``P-1`` and is compared after its unload in
       phase ``P`` (`Windows and Compare`_).
   * - START under the abort line that also breaks the launch rule
     - The abort line decides. ``RESP_REFUSED`` from a WRITE. From a GWRITE, ``RESP_OK`` and the
       START is discarded.
   * - START that breaks the launch rule while a session is active
     - ``RESP_BUSY``, as the order of `Session States`_ gives.
   * - MEMORY or REPAIR START while ``EP_CFG0`` has ``launch_shift`` set
     - Accepted as usual. ``launch_shift`` is ignored.
   * - Descriptor that breaks the launch rule and fails another check of its admission row
     - Skipped once with ERROR. ``LAUNCH_SKIPS`` counts it once.
   * - Descriptor that breaks the launch rule for a powered-down domain
     - Skipped with ERROR, not NOT_RUN, and counted, because the launch rule comes first.
   * - Group descriptor that breaks the launch rule on one member
     - Skipped with ERROR, reported once for every member in member order, and counted once.
   * - Launch-rule skip while ``LAUNCH_SKIPS`` is 0xFFFF
     - The count stays at 0xFFFF.
   * - ``rst_n`` in mid LOS session
     - As in `Resets`_. From the second ``clk`` edge after the assertion ``dom_clk_en`` is high
       and ``dom_scan_en`` low. No fault collector event is given for the session, ``EP_CFG0``
       returns to its reset value (LOC, ``S`` of 0), and the isolated domain is reset and then
       released. An APB access in the first cycle after the release is served after at most
       two wait cycles.
   * - ``por_n`` in mid LOS session
     - As in `Resets`_. Every output takes its reset value at the assertion, ``dom_iso_req``
       included, and ``EP_CFG0`` returns to its reset value. An APB access in the first cycle
       after the release is served after at most two wait cycles.
   * - ``trst_n`` in mid LOS session
     - A session started by the scheduler runs on unchanged. A session started by the tester
       is aborted by the relock (`Across Units`_). The tester must unlock again before its next
       ring access (`Resets`_).
   * - ``dom_pwr_on[d]`` low in mid LOS session on ``d``
     - As in `Resets`_. The session ends with ERROR, ``EP_CFG0`` returns to its reset value,
       and the sessions of other domains run on. When power returns, the isolated domain is
       reset and then released, and SYNC precedes every other request to ``d``.
   * - The first START applied after a reset of the endpoint with no new ``EP_CFG0`` write, on a
       domain whose bit of ``ScanEnOneCycle`` is 0
     - ``RESP_SCAN_EN``, because the reset value of ``EP_CFG0`` has ``settle`` 0.

Common Blocks
=============

Synchronizers
-------------

Every signal that enters a clock domain asynchronously passes through ``jlb_sync2``, a two-flop
synchronizer of parameterized width and reset value. Resets are synchronized by
``jlb_rst_sync``, which asserts its output asynchronously with its input and releases it at the
second rising clock edge after the input is released. Apart from bundled data that a handshake
holds stable, these two blocks are the only places in the design where a flop samples an
asynchronous signal. Their parameters and ports are listed below.

.. list-table:: Synchronizer interfaces
   :header-rows: 1
   :widths: 18 22 12 48

   * - Block
     - Name
     - Direction
     - Description
   * - ``jlb_sync2``
     - ``Width``, ``ResetValue``
     - parameter
     - Bit count (default 1) and value held in reset (default 0)
   * - ``jlb_sync2``
     - ``clk``, ``rst_n``
     - in
     - Destination clock and its asynchronous reset
   * - ``jlb_sync2``
     - ``async_in``, ``sync_out``
     - in, out
     - Input and its value two rising edges later
   * - ``jlb_rst_sync``
     - ``clk``
     - in
     - Clock of the domain that receives the reset
   * - ``jlb_rst_sync``
     - ``rst_async_n``, ``rst_sync_n``
     - in, out
     - Reset input and its synchronized version

Each bit of ``jlb_sync2`` is synchronized on its own, so a multi-bit value is only coherent when
its bits change one at a time or are held stable for longer than the synchronizer delay.

Handshake Clock Crossing
------------------------

Crossing Operation
~~~~~~~~~~~~~~~~~~

``jlb_cdc_hs`` carries one data word at a time from a source clock domain to a destination clock
domain. The source offers a word with ``src_valid`` and hands it over when ``src_ready`` is high.
The word is held in a source register, not reset, and the request line toggles. The toggle
reaches the destination through ``jlb_sync2`` and two more flops. The destination copies the
held word into its own register and presents it with ``dst_valid`` until ``dst_ready`` takes it.
Only then does the acknowledge line toggle back to the source, which accepts the next word once
it has seen the acknowledge. The source register therefore never changes while the destination
may sample it. The ports are listed below.

.. list-table:: jlb_cdc_hs ports
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Description
   * - ``Width``
     - parameter
     - Data width (default 32)
   * - ``src_clk``, ``src_rst_n``
     - in
     - Source clock and its reset (asynchronous assertion, synchronous release)
   * - ``src_valid``, ``src_data``
     - in
     - Word offered by the source
   * - ``src_ready``
     - out
     - Word taken in this cycle when ``src_valid`` is high
   * - ``src_drop_p``
     - out
     - One-cycle pulse. The word in flight was abandoned because the destination was reset.
   * - ``dst_clk``, ``dst_rst_n``
     - in
     - Destination clock and its reset
   * - ``dst_valid``, ``dst_data``
     - out
     - Word presented to the destination, held until taken
   * - ``dst_ready``
     - in
     - Destination takes the word in this cycle

A word reaches ``dst_valid`` five destination cycles after the source takes it, and
``src_ready`` returns four source cycles after the destination takes it, each plus up to one
cycle of synchronizer uncertainty. The block is meant for control traffic such as the TAP
requests, not for streaming.

Clock Crossing Resets
~~~~~~~~~~~~~~~~~~~~~

The two sides have separate resets, and either may be reset alone. Each side sees the other
side's reset through a ``jlb_rst_sync`` followed by a ``jlb_sync2``, so the far reset is asserted
and released synchronously in the local clock and a reset pulse of any length is seen. No flop of
either side is reset asynchronously by the other side's reset.

The two sides run a session handshake on two level lines (``open``) beside the request and
acknowledge toggles. A side that has been reset, or that sees the far side reset, closes its
session, returns its toggle to zero, and opens again only after the far side has confirmed the
close. The destination also waits until the request it sees is zero, and the source until the
acknowledge it sees is zero, so both toggles start a new session from the same value. While a
side is closed, ``src_ready`` or ``dst_valid`` is low, so no port accepts a transfer while the
logic behind it is in reset. A transfer in flight when a reset arrives ends as listed below.

.. list-table:: Transfer in flight at a reset
   :header-rows: 1
   :widths: 26 74

   * - Reset
     - Outcome
   * - Source reset
     - The transfer is lost to the source. If the destination has already copied the word, the
       word is still presented and can be taken once. It is never presented twice.
   * - Destination reset
     - A word not yet taken at the destination is discarded. The source pulses ``src_drop_p``
       unless it had already seen the acknowledge. A word that was taken just before the reset
       can also be reported as dropped, because its acknowledge may not have reached the source.
       It was delivered once and is never delivered again.
   * - Both
     - Both sides start a new session. Nothing from before the resets is delivered afterwards.

After its own reset the source stays closed until it has exchanged four beats with the
destination. The destination toggles its beat each time it sees its last beat returned, and the
source returns each new beat, so the exchange takes at least six destination clock edges after
the release. By then the destination has seen the reset and dropped every request and open
level from before it, so the source register never changes while the destination may still
sample it for an old request. While the destination clock is stopped, a source that has been
reset stays closed. The exchange stops once the source has counted its four beats.

The destination settles in the same way after its own reset, on a second pair of lines. It
stays closed until it has exchanged four marks with the source. The source toggles its mark
each time it sees its last mark returned, and the destination returns each new mark, so the
exchange takes at least six source clock edges after the release. Only then can the
destination take the source's open level as low, and it opens again only after the source has
opened a new session with its request at zero. By then the source has seen the destination
reset, closed its session and returned its request to zero, and every synchronized copy of the
source's state at the destination holds a value sent after the release, not its reset value.
A destination reset of any length, also one shorter than two source clock periods, therefore
never presents a word a second time, never loses a word without ``src_drop_p`` and never leaves
the source waiting for a close that does not come. While the source clock is stopped, a
destination that has been reset stays closed. This exchange also stops once the destination
has counted its four marks.

The request and acknowledge paths are two flops longer than the path of the far reset. A reset
that moves a toggle back to zero is therefore always seen before that toggle edge, and it is
never taken for a transfer. A source offer made in the first cycle after either reset is held
until the new session is open and is then transferred normally. If the source had not yet seen a
destination reset when it took the offer, the offer ends with ``src_drop_p``.

The extra flops on the request and acknowledge paths and the zero-toggle condition for opening a
session guard against metastability resolving differently on two synchronizers.

FIFO
----

``jlb_fifo`` is a first-in first-out buffer built from flops, with valid/ready handshakes on both
ends. A push is taken when ``push_valid`` and ``push_ready`` are both high, and a pop when
``pop_valid`` and ``pop_ready`` are both high. ``push_ready`` is high exactly when the FIFO is
not full, even if a pop happens in the same cycle, so no combinational path runs from
``pop_ready`` to ``push_ready``. ``pop_data`` is the oldest entry and is valid while
``pop_valid`` is high. The ports are listed below.

.. list-table:: jlb_fifo ports
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Description
   * - ``Width``, ``Depth``
     - parameter
     - Entry width and entry count (any count of 1 or more)
   * - ``push_valid``, ``push_data``
     - in
     - Entry offered for writing
   * - ``push_ready``
     - out
     - High when the FIFO is not full
   * - ``pop_valid``, ``pop_data``
     - out
     - High when the FIFO is not empty, with the oldest entry
   * - ``pop_ready``
     - in
     - The oldest entry is removed in this cycle
   * - ``count``
     - out
     - Entries held, ``$clog2(Depth + 1)`` bits

The storage is not reset, and a reset empties the FIFO by clearing its pointers and count.
Elaboration fails when ``Width * Depth`` exceeds 4096 bits, because larger storage must use a RAM
wrapper.

Constant Tables
===============

Table Generation
----------------

The package ``jlb_tables_pkg`` (``rtl/common/jlb_tables_pkg.sv``) and the file
``dv/model/jlb_tables.json`` are written by ``scripts/gen_tables.py`` (``make tables``) from a
fixed random seed and hold the same tables. The script checks every table before writing and
exits with a non-zero status when a check fails. ``scripts/gen_tables.py --check`` writes nothing
and fails when the committed files differ from what the script generates. The package holds only
constants. The JSON file holds the same tables under the keys ``prpg_feedback``,
``phase_shifter_taps``, ``compactor_columns`` and ``mask_expander_taps``, together with the
polynomials and the seed. The contents are listed below.

.. list-table:: Table contents
   :header-rows: 1
   :widths: 30 70

   * - Constant
     - Content
   * - ``PrpgPoly``, ``MisrPoly``
     - ``64'h1B``: x^64 + x^4 + x^3 + x + 1, x^64 implied
   * - ``MaskPrpgPoly``
     - ``32'h0040_0007``: x^32 + x^22 + x^2 + x + 1
   * - ``NumPrpgFeedback``, ``PrpgFeedback``
     - Feedback pairs {i, j} of the PRPG ring generator
   * - ``PrpgTaps``
     - Mask of the ring stages that receive feedback
   * - ``PhaseShifterTaps[512][3]``
     - PRPG stages XORed into each scan chain
   * - ``CompactorColumns[512][3]``
     - Compactor outputs driven by each scan chain
   * - ``MaskExpanderTaps[512][3]``
     - Mask PRPG stages XORed into the mask bit of each scan chain

PRPG Ring Generator
-------------------

The PRPG has 64 stages in a ring. Stage i takes stage i-1 (stage 0 takes stage 63), and each pair
{i, j} of ``PrpgFeedback`` adds stage j into stage i. The characteristic polynomial is
x^64 + x^4 + x^3 + x + 1, which is primitive. It is the reciprocal of the n = 64 entry (taps 64,
63, 61, 60) in the maximum-length tap table of the application note "Efficient Shift Registers,
LFSR Counters, and Long Pseudo-Random Sequence Generators".

The ring is derived by the tap-shifting transformation of the paper "Ring generators - new
devices for embedded test applications". The starting point is the internal-XOR LFSR of the
polynomial drawn as a ring, with taps {1, 63}, {3, 63} and {4, 63}. A tap {i, j} closes a cycle
that skips the stages between j and i and contributes x^skip to the characteristic polynomial,
and two taps whose skipped stages do not overlap also close a joint cycle that contributes the
product of their terms. For this polynomial the three taps cannot be spread apart with the
polynomial unchanged. Shifting the skip-3 tap half way round the ring creates the joint cycle
with the skip-1 tap, whose term x^4 replaces the skip-4 tap, since
(1 + x)(1 + x^3) = 1 + x + x^3 + x^4. The result has two taps, {1, 63} and {35, 31}, on opposite
sides of the ring, and every stage has at most one extra XOR input.

The script checks the ring in two ways. Berlekamp-Massey on 256 output bits of stage 0 must give
exactly the cited polynomial, and the transition matrix M must satisfy M^(2^64-1) = I and
M^((2^64-1)/p) != I for each prime factor p of 2^64 - 1 (3, 5, 17, 257, 641, 65537 and
6700417), so the polynomial is primitive. Should the shifted ring fail, the script falls back to
the internal-XOR ring and says so.

Phase Shifter, Compactor and Mask Expander
------------------------------------------

Each scan chain c receives the XOR of three distinct PRPG stages. With v_c the 64-bit row vector
of these stages, the chain sees the sequence v_c M^k s_0 at shift k. The triples are drawn at
random and a triple is kept only when none of v_c M^k for k from 0 to 255 equals any vector of
that kind of an earlier chain. The script then checks all 512 chains again: no v_c M^k with k
from 0 to 255 may equal v_d for another chain d, and all triples are distinct. No two chains
therefore receive the same sequence shifted by less than 256 cycles.

The compactor columns are weight-3 columns over the 64 outputs. They are built from eight cyclic
base triples {0, d1, d2} modulo 64 whose differences are all distinct, each taken at 64 offsets,
and are then assigned to the chains in random order. The script checks that each column has
three distinct outputs, that every output is used by exactly 24 chains, that every column is
nonzero and that all 512 columns are distinct. The last two checks guarantee that any single- or
double-chain error in one shift cycle changes the compactor output. Two columns also share at
most one output, which the script checks as well, so any three-chain error is detected too.

The mask expander gives each chain three distinct stages of the 32-bit mask PRPG. The script
checks that all 512 triples are distinct.
