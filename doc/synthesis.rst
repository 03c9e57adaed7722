========================
Japonica-LBIST Synthesis
========================

.. sectnum::

Synthesis Flow
==============

``make synth`` synthesizes the full-size block (``jlb_top``) and every unit that is also built
alone. The cells are the RVT standard cells of the ASAP7 platform of OpenROAD-flow-scripts, at
the slow (SS) corner with NLDM timing, and the cells that the platform bars from use are barred
here as well. Registers keep their polarity, so the netlist can be proved against the RTL. Each
top gets its reports and netlist in ``build/synth/<top>/``, and ``build/synth/summary.txt``
holds one line for each top. The synthesis tool and its settings are described in
``tools/README.rst``.

The constraints are ``syn/jlb_top.sdc`` for the block and ``syn/jlb_unit.sdc`` for a unit
built alone, which takes the unit's name from ``DESIGN_NAME``. Both are written for the layout
flow as well. Times are in ps.

.. list-table:: Clocks and port delays
   :header-rows: 1
   :widths: 18 16 66

   * - Item
     - Value
     - Notes
   * - ``clk``
     - 2222 ps
     - 450 MHz, controller, ring and scan
   * - ``tck``
     - 20000 ps
     - 50 MHz, JTAG. Unrelated to ``clk``.
   * - Input delay
     - max 30 %, min 0
     - Of the period of the port's clock, on every input
   * - Output delay
     - max 30 %, min 0
     - Of the period of the port's clock, on every output
   * - Crossing bound
     - max 2222 ps
     - Every path between ``clk`` and ``tck``, clock latency not counted, no hold check

The clocks ``clk`` and ``tck`` come from unrelated sources, so no hold check between them means
anything, and the constraints take every path between them out of hold timing. The setup side is
bounded instead of cut. Every crossing path must arrive within one ``clk`` period (2,222 ps),
counted without clock latency. The bound is needed for the bundled data of the handshake crossing
in the unlock unit. Its capture register loads only after the request toggle has passed the two
synchronizer flops and two more delay flops, so the data must settle within the synchronizer's
latency of two destination cycles, which is 4,444 ps with ``clk`` as destination and 40,000 ps
with ``tck``. The same bound on the synchronizer and reset synchronizer inputs keeps the request
no later than its data.

The JTAG ports (``jtag_*``, ``trst_n``) belong to ``tck`` and all other synchronous ports to
``clk``. The asynchronous inputs (``por_n``, ``rst_n``, ``trst_n``, ``key_on``, ``key_off``,
``abort_req``, ``dom_iso_ack``, ``dom_rst_ack`` and ``dom_pwr_on``) also get delays, and a false
path from the port. Each of them is read only by the first flop of its synchronizer, or clears
flops asynchronously and is released through a reset synchronizer. The constraint files give
the reason for every exception.

Synthesis Results
=================

All figures below were measured by ``make synth`` with the earlier constraints, which cut the
paths between ``clk`` and ``tck`` instead of bounding them, and they have not been repeated with
the crossing bound. Area is the sum of the cell areas. The
estimated slack includes the wires, the clock tree and the port buffers that layout will add.
The ideal-clock slack is timed with ideal clocks and wires by fan-out. Hold is not timed in
synthesis. A dash means that the unit has no such clock.

.. list-table:: Synthesis at the slow corner
   :header-rows: 1
   :widths: 16 10 9 11 11 11 12 10

   * - Top
     - Cells
     - Flops
     - Area (um²)
     - WNS clk, estimate (ps)
     - WNS clk, ideal (ps)
     - WNS tck, ideal (ps)
     - Run time (s)
   * - ``jlb_top``
     - 190,944
     - 47,126
     - 29,271.2
     - 74
     - 79.3
     - 3,902.1
     - 28.4
   * - ``jlb_domain``
     - 27,843
     - 6,584
     - 4,262.8
     - 26
     - 155.5
     - ``-``
     - 5.5
   * - ``jlb_sched``
     - 42,737
     - 10,956
     - 6,303.3
     - 58
     - -37.0
     - ``-``
     - 8.7
   * - ``jlb_regs``
     - 8,309
     - 2,079
     - 1,248.6
     - 168
     - 22.8
     - ``-``
     - 1.6
   * - ``jlb_snet_host``
     - 26,269
     - 6,900
     - 4,042.9
     - 6
     - -13.6
     - ``-``
     - 4.6
   * - ``jlb_snet_node``
     - 1,321
     - 363
     - 197.0
     - 651
     - 723.4
     - ``-``
     - 0.3
   * - ``jlb_ep``
     - 13,693
     - 3,273
     - 2,118.4
     - 12
     - 79.9
     - ``-``
     - 3.3
   * - ``jlb_dp``
     - 12,934
     - 2,951
     - 1,974.4
     - 39
     - -161.2
     - ``-``
     - 2.0
   * - ``jlb_iso``
     - 219
     - 40
     - 31.0
     - 796
     - 806.2
     - ``-``
     - 0.4
   * - ``jlb_auth``
     - 3,971
     - 1,124
     - 666.1
     - 604
     - 458.2
     - 3,905.4
     - 1.3

``jlb_top`` meets 450 MHz on ``clk`` and 50 MHz on ``tck``. The run time is that of one top on
eight threads. The ``tck`` figure is the path from the TDO flop, which is clocked on the falling
edge, to ``jtag_tdo``. Three units built alone show negative slack with ideal clocks although
their estimate meets the clock. Their worst paths start at an input port, which the unit
constraints charge with 30% of the period, and inside ``jlb_top`` these ports are driven by
flops of the neighbouring unit. ``jlb_dp`` is the worst, from ``ep_seq_start_p`` to the window
position counter of the sequencer.

Timing Margin
=============

The synthesis trades the slack of a met clock for area, so the worst paths of every run end
close to zero slack whatever their depth. The margin was therefore measured by running
``make synth`` once more with the ``clk`` period set to 1700 ps (588 MHz) in copies of both
constraint files. Every top in the table above still met the clock by the estimate, with its
area within 2.4 % of the 450 MHz result (``jlb_top`` 28,279.4 um², 4 ps of slack). The block
therefore had at least 500 ps of margin at 450 MHz before layout. This run and the path table
below were made on an earlier revision, before the unlock unit joined ``jlb_top``, the transmit
word of the endpoint was registered and the scheduler paired its pushes. They were not repeated
on the current revision.

The deepest logic found is the CRC-16 step over one 32-bit ring word. It is listed below with
its estimated slack at 450 MHz.

.. list-table:: Deepest paths at 450 MHz
   :header-rows: 1
   :widths: 16 30 38 8 8

   * - Unit
     - From, to
     - Logic
     - Cells
     - Slack (ps)
   * - ``jlb_ep``
     - ``node_ep_rx_flit_q`` (node), ``u_link.rx_crc_q``
     - Start-of-packet select, then the receive CRC step
     - 14
     - 3
   * - ``jlb_ep``
     - ``u_link.tx_rd_ptr_q``, ``u_link.tx_crc_q``
     - Transmit word select (header, buffer read, status or trailer), then the CRC step
     - 20
     - 27
   * - ``jlb_snet_host``
     - ``dom_pwr_on``, ``u_tx.crc_q``
     - Channel and replay buffer select, header build, then the CRC step
     - 22
     - 15
   * - ``jlb_snet_host``
     - ``u_rx.in_q``, ``u_rx.crc_q``
     - Receive CRC step
     - 14
     - 43
