// ============================================================================
// jlb_ep_link.sv
// Endpoint link layer: receive checks and transmit queue
// ============================================================================

module jlb_ep_link
  import jlb_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic         [     NodeW-1:0]            ep_id,
    input  ring_flit_t                               node_ep_rx_flit,
    output ring_flit_t                               ep_node_tx_flit,
    input  logic                                     node_ep_tx_ready,
    output logic                                     link_ep_wr_valid,
    output logic                                     link_ep_wr_last,
    output logic                                     link_ep_wr_group,
    output logic         [  RegAddrW-1:0]            link_ep_wr_addr,
    output logic         [     RingW-1:0]            link_ep_wr_data,
    input  resp_code_e                               ep_link_wr_code,
    output logic                                     link_ep_rd_valid,
    output logic         [  RegAddrW-1:0]            link_ep_rd_addr,
    output logic         [           2:0]            link_ep_rd_len,
    input  logic         [MaxReadLen-1:0][RingW-1:0] ep_link_rd_data,
    input  resp_code_e                               ep_link_rd_code,
    input  status_word_t                             ep_link_status,
    input  logic                                     ep_link_status_req_p
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  // Payload of two maximal packets. Header and CRC result sit in the descriptor.
  localparam int unsigned RxDepth = 2 * MaxPayload;
  localparam int unsigned RxIdxW = $clog2(RxDepth);
  localparam int unsigned RxPtrW = RxIdxW + 1;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DescIdxW = $clog2(DescDepth);
  localparam int unsigned DescPtrW = DescIdxW + 1;
  localparam int unsigned TxSlots = WindowDepth;
  localparam int unsigned TxIdxW = $clog2(TxSlots);
  localparam int unsigned TxPtrW = TxIdxW + 1;
  localparam int unsigned ReadLenW = 3;
  localparam int unsigned TxWordW = 3;

  typedef struct packed {
    pkt_hdr_t        hdr;
    logic [LenW-1:0] words;
    logic            crc_ok;
  } rx_desc_t;

  typedef enum logic {
    CONS_DECIDE,
    CONS_WRITE
  } cons_state_e;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_SLOT,
    TX_STATUS
  } tx_state_e;

  typedef enum logic {
    SLOT_NACK,
    SLOT_RDATA
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e          kind;
    logic [SeqW-1:0]     seq;
    logic [ReadLenW-1:0] len;
    resp_code_e          code;
    logic                ready;
  } tx_slot_t;

  // Completion event, one per decided request
  typedef struct packed {
    logic              valid;
    logic              group;
    logic              ack_update;
    logic [SeqW-1:0]   ack;
    logic              status;
    logic              write;
    logic              code_from_ep;
    resp_code_e        code;
    logic              read;
    logic              read_present;
    logic              has_slot;
    logic [TxIdxW-1:0] slot;
  } link_event_t;

  function automatic resp_code_e worse_code(input resp_code_e first, input resp_code_e second);
    return (first > second) ? first : second;
  endfunction

  // ==========================================================================
  // Receive framing and CRC
  // ==========================================================================

  logic                  rx_busy_q;
  logic     [  CrcW-1:0] rx_crc_q;
  pkt_hdr_t              rx_hdr_q;
  logic     [  LenW-1:0] rx_words_q;
  logic                  rx_overrun_q;
  logic     [RxPtrW-1:0] rx_fill_ptr_q;
  logic     [RxPtrW-1:0] rx_commit_ptr_q;
  logic     [RxPtrW-1:0] rx_read_ptr_q;
  logic     [ RingW-1:0] rx_buffer_q     [RxDepth];

  logic                  rx_start;
  logic                  rx_middle;
  logic                  rx_end;
  logic                  rx_space;
  logic                  rx_write;
  logic     [  CrcW-1:0] rx_crc_d;
  logic                  rx_crc_good;
  logic     [RxPtrW-1:0] rx_used;

  assign rx_start = node_ep_rx_flit.valid && node_ep_rx_flit.sop && !node_ep_rx_flit.eop;
  assign rx_middle = node_ep_rx_flit.valid && !node_ep_rx_flit.sop && !node_ep_rx_flit.eop &&
      rx_busy_q;
  assign rx_end = node_ep_rx_flit.valid && !node_ep_rx_flit.sop && node_ep_rx_flit.eop && rx_busy_q;

  assign rx_used = rx_fill_ptr_q - rx_read_ptr_q;
  assign rx_space = (rx_used != RxPtrW'(RxDepth));
  assign rx_write = rx_middle && rx_space && !rx_overrun_q && (rx_words_q != LenW'(MaxPayload));

  assign rx_crc_d = crc16_step(rx_start ? CrcInit : rx_crc_q, node_ep_rx_flit.data, RingW);
  assign rx_crc_good = (crc16_step(
      rx_crc_q, node_ep_rx_flit.data, RespCodeW
  ) == node_ep_rx_flit.data[CrcW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_busy_q <= 1'b0;
    end else if (rx_start || rx_end) begin
      rx_busy_q <= rx_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_crc_q <= CrcInit;
    end else if (rx_start || rx_middle) begin
      rx_crc_q <= rx_crc_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hdr_q <= '0;
    end else if (rx_start) begin
      rx_hdr_q <= pkt_hdr_t'(node_ep_rx_flit.data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_words_q <= '0;
    end else if (rx_start) begin
      rx_words_q <= '0;
    end else if (rx_write) begin
      rx_words_q <= rx_words_q + LenW'(1);
    end
  end

  // A payload word that finds no room marks the packet bad, so it is never applied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_overrun_q <= 1'b0;
    end else if (rx_start) begin
      rx_overrun_q <= 1'b0;
    end else if (rx_middle && !rx_write) begin
      rx_overrun_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fill_ptr_q <= '0;
    end else if (rx_start) begin
      rx_fill_ptr_q <= rx_commit_ptr_q;
    end else if (rx_write) begin
      rx_fill_ptr_q <= rx_fill_ptr_q + RxPtrW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rx_write) begin
      rx_buffer_q[rx_fill_ptr_q[RxIdxW-1:0]] <= node_ep_rx_flit.data;
    end
  end

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  rx_desc_t                desc_q        [DescDepth];
  logic     [DescPtrW-1:0] desc_wr_ptr_q;
  logic     [DescPtrW-1:0] desc_rd_ptr_q;
  logic                    desc_full;
  logic                    desc_empty;
  logic                    desc_push;
  logic                    desc_pop;
  rx_desc_t                desc_in;
  rx_desc_t                desc_head;

  assign desc_full  = (desc_wr_ptr_q - desc_rd_ptr_q) == DescPtrW'(DescDepth);
  assign desc_empty = (desc_wr_ptr_q == desc_rd_ptr_q);
  assign desc_push  = rx_end && !desc_full;
  assign desc_head  = desc_q[desc_rd_ptr_q[DescIdxW-1:0]];

  always_comb begin
    desc_in = '0;
    desc_in.hdr = rx_hdr_q;
    desc_in.words = rx_words_q;
    desc_in.crc_ok = rx_crc_good && !rx_overrun_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr_q <= '0;
    end else if (desc_push) begin
      desc_wr_ptr_q <= desc_wr_ptr_q + DescPtrW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rd_ptr_q <= '0;
    end else if (desc_pop) begin
      desc_rd_ptr_q <= desc_rd_ptr_q + DescPtrW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_q[desc_wr_ptr_q[DescIdxW-1:0]] <= desc_in;
    end
  end

  // Only payload of good packets is committed; a bad packet leaves nothing to skip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_commit_ptr_q <= '0;
    end else if (desc_push && desc_in.crc_ok) begin
      rx_commit_ptr_q <= rx_fill_ptr_q;
    end
  end

  // ==========================================================================
  // Request decision
  // ==========================================================================

  cons_state_e                cons_state_q;
  logic        [RegAddrW-1:0] cons_addr_q;
  logic        [    LenW-1:0] cons_left_q;
  logic        [    SeqW-1:0] cons_ack_q;
  logic                       cons_group_q;
  logic        [    SeqW-1:0] expected_q;
  logic        [    SeqW-1:0] group_expected_q;
  logic        [  TxPtrW-1:0] tx_wr_ptr_q;
  logic        [  TxPtrW-1:0] tx_rd_ptr_q;

  /* verilator lint_off UNUSEDSIGNAL */  // source field covered by the CRC only
  pkt_hdr_t                   head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    SeqW-1:0] seq_distance;
  logic        [    SeqW-1:0] unicast_distance;
  logic        [    SeqW-1:0] group_distance;
  logic                       head_group;
  logic                       head_write;
  logic                       head_sync;
  logic                       group_member;
  logic                       in_sequence;
  logic                       duplicate;
  logic                       well_formed;
  logic                       accepted;
  logic                       unicast_synced_q;
  logic                       group_synced_q;
  logic                       read_len_ok;
  logic                       slot_free;
  logic                       decide;
  logic                       do_nack;
  logic                       do_sync;
  logic                       do_write;
  logic                       do_write_dup;
  logic                       do_read;
  logic                       write_words;
  logic                       write_word_valid;
  logic                       write_word_last;
  logic        [    SeqW-1:0] expected_next;

  assign head_hdr = desc_head.hdr;

  // Group requests run in their own sequence space. Both distances are
  // formed side by side so the opcode only selects the result.
  assign head_group = is_group_op(head_hdr.op);
  assign head_write = (head_hdr.op == OP_WRITE) || (head_hdr.op == OP_GWRITE);
  assign head_sync = (head_hdr.op == OP_SYNC) || (head_hdr.op == OP_GSYNC);
  assign group_member = (head_hdr.dst & (NodeW'(1) << ep_id)) != '0;
  assign unicast_distance = head_hdr.seq - expected_q;
  assign group_distance = head_hdr.seq - group_expected_q;
  assign seq_distance = head_group ? group_distance : unicast_distance;
  assign in_sequence = (seq_distance == '0);
  assign duplicate = seq_distance[SeqW-1];
  assign expected_next = (head_group ? group_expected_q : expected_q) + SeqW'(1);
  assign read_len_ok = (head_hdr.len != '0) && (head_hdr.len <= LenW'(MaxReadLen));
  assign slot_free = (tx_wr_ptr_q - tx_rd_ptr_q) != TxPtrW'(TxSlots);

  always_comb begin
    unique case (head_hdr.op)
      OP_WRITE, OP_GWRITE: well_formed = (desc_head.words == head_hdr.len);
      OP_READ, OP_SYNC, OP_GSYNC: well_formed = (desc_head.words == '0);
      default: well_formed = 1'b0;
    endcase
    well_formed = well_formed && (head_group ? group_member : (head_hdr.dst == ep_id));
  end

  // A request sent before this endpoint's reset can still be on the ring
  // with the seq that a reset endpoint expects. WRITE and READ are
  // therefore dropped until the first SYNC, and GWRITE until the first GSYNC.
  assign accepted = desc_head.crc_ok && well_formed &&
      (head_sync || (head_group ? group_synced_q : unicast_synced_q));

  assign decide = (cons_state_q == CONS_DECIDE) && !desc_empty;
  assign desc_pop = decide;
  assign do_nack = decide && !desc_head.crc_ok;
  assign do_sync = decide && accepted && head_sync;
  assign do_write = decide && accepted && head_write && in_sequence;
  assign do_write_dup = decide && accepted && head_write && duplicate;
  assign do_read = decide && accepted && (head_hdr.op == OP_READ) && (in_sequence || duplicate);

  // Stream synchronization since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unicast_synced_q <= 1'b0;
    end else if (do_sync && !head_group) begin
      unicast_synced_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_synced_q <= 1'b0;
    end else if (do_sync && head_group) begin
      group_synced_q <= 1'b1;
    end
  end

  assign write_words = do_write && (head_hdr.len != '0);

  assign write_word_valid = write_words || (cons_state_q == CONS_WRITE);
  assign write_word_last = write_words ? (head_hdr.len == LenW'(1)) : (cons_left_q == LenW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_state_q <= CONS_DECIDE;
    end else if (write_word_valid) begin
      cons_state_q <= write_word_last ? CONS_DECIDE : CONS_WRITE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_addr_q <= '0;
      cons_left_q <= '0;
    end else if (write_word_valid) begin
      cons_addr_q <= (write_words ? head_hdr.addr : cons_addr_q) + RegAddrW'(1);
      cons_left_q <= (write_words ? head_hdr.len : cons_left_q) - LenW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_ack_q   <= '0;
      cons_group_q <= 1'b0;
    end else if (write_words) begin
      cons_ack_q   <= expected_next;
      cons_group_q <= head_group;
    end
  end

  // Expected sequence numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else if (do_sync && !head_group) begin
      expected_q <= head_hdr.seq + SeqW'(1);
    end else if ((do_write && !head_group) || (do_read && in_sequence && slot_free)) begin
      expected_q <= expected_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_expected_q <= '0;
    end else if (do_sync && head_group) begin
      group_expected_q <= head_hdr.seq + SeqW'(1);
    end else if (do_write && head_group) begin
      group_expected_q <= expected_next;
    end
  end

  // Receive buffer read pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_read_ptr_q <= '0;
    end else if (write_word_valid) begin
      rx_read_ptr_q <= rx_read_ptr_q + RxPtrW'(1);
    end else if (decide && desc_head.crc_ok) begin
      rx_read_ptr_q <= rx_read_ptr_q + RxPtrW'(desc_head.words);
    end
  end

  // ==========================================================================
  // Register write and read requests
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ep_wr_valid <= 1'b0;
      link_ep_wr_last  <= 1'b0;
      link_ep_wr_group <= 1'b0;
    end else begin
      link_ep_wr_valid <= write_word_valid;
      link_ep_wr_last  <= write_word_valid && write_word_last;
      link_ep_wr_group <= write_word_valid && (write_words ? head_group : cons_group_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ep_wr_addr <= '0;
      link_ep_wr_data <= '0;
    end else if (write_word_valid) begin
      link_ep_wr_addr <= write_words ? head_hdr.addr : cons_addr_q;
      link_ep_wr_data <= rx_buffer_q[rx_read_ptr_q[RxIdxW-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ep_rd_addr <= '0;
      link_ep_rd_len  <= '0;
    end else if (do_read) begin
      link_ep_rd_addr <= head_hdr.addr;
      link_ep_rd_len  <= head_hdr.len[ReadLenW-1:0];
    end
  end

  // ==========================================================================
  // Completion events
  // ==========================================================================

  localparam int unsigned CodeHistW = $clog2(WindowDepth);

  link_event_t event_d;
  link_event_t event_o_q;
  link_event_t event_c_q;
  resp_code_e  code_hist_q[WindowDepth];
  resp_code_e  event_code;

  always_comb begin
    event_d = '0;
    event_d.code = RESP_OK;
    event_d.slot = tx_wr_ptr_q[TxIdxW-1:0];
    event_d.has_slot = slot_free;
    if (write_word_valid && write_word_last) begin
      event_d.valid = 1'b1;
      event_d.group = write_words ? head_group : cons_group_q;
      event_d.ack_update = 1'b1;
      event_d.ack = write_words ? expected_next : cons_ack_q;
      event_d.status = 1'b1;
      event_d.write = 1'b1;
      event_d.code_from_ep = 1'b1;
    end else if (do_write && !write_words) begin
      // WRITE with no payload words
      event_d.valid = 1'b1;
      event_d.group = head_group;
      event_d.ack_update = 1'b1;
      event_d.ack = expected_next;
      event_d.status = 1'b1;
      event_d.write = 1'b1;
      event_d.code = RESP_BAD_LEN;
    end else if (do_write_dup) begin
      // A duplicate WRITE carries its original code again, in case the
      // STATUS that reported it was lost. A duplicate GWRITE reports RESP_OK.
      event_d.valid  = 1'b1;
      event_d.group  = head_group;
      event_d.status = 1'b1;
      event_d.code   = head_group ? RESP_OK : code_hist_q[head_hdr.seq[CodeHistW-1:0]];
    end else if (do_sync) begin
      event_d.valid = 1'b1;
      event_d.group = head_group;
      event_d.ack_update = 1'b1;
      event_d.ack = head_hdr.seq + SeqW'(1);
      event_d.status = 1'b1;
    end else if (do_read) begin
      event_d.valid = 1'b1;
      event_d.ack_update = in_sequence && slot_free;
      event_d.ack = expected_next;
      event_d.read = 1'b1;
      event_d.read_present = read_len_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_o_q <= '0;
      event_c_q <= '0;
    end else begin
      event_o_q <= event_d;
      event_c_q <= event_o_q;
    end
  end

  assign link_ep_rd_valid = event_o_q.valid && event_o_q.read && event_o_q.read_present &&
      event_o_q.has_slot;

  // ==========================================================================
  // Acknowledgement and STATUS bookkeeping
  // ==========================================================================

  logic       [SeqW-1:0] ack_q;
  logic       [SeqW-1:0] group_ack_q;
  logic                  status_pend_q;
  resp_code_e            code_acc_q;
  logic                  event_status;
  logic                  status_hdr_pop;
  logic                  status_req;

  assign event_status = event_c_q.valid && event_c_q.status;
  assign event_code   = event_c_q.code_from_ep ? ep_link_wr_code : event_c_q.code;

  // Code of each applied WRITE, by the low bits of its seq
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < WindowDepth; entry++) code_hist_q[entry] <= RESP_OK;
    end else if (event_c_q.valid && event_c_q.write && !event_c_q.group) begin
      code_hist_q[CodeHistW'(event_c_q.ack-SeqW'(1))] <= event_code;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= '0;
    end else if (event_c_q.valid && event_c_q.ack_update && !event_c_q.group) begin
      ack_q <= event_c_q.ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ack_q <= '0;
    end else if (event_c_q.valid && event_c_q.ack_update && event_c_q.group) begin
      group_ack_q <= event_c_q.ack;
    end
  end

  // Status changes are not reported before the first SYNC or GSYNC, because
  // until then neither acknowledgement carries a meaning for the host
  assign status_req = event_status ||
      (ep_link_status_req_p && (unicast_synced_q || group_synced_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_pend_q <= 1'b0;
    end else if (status_req || status_hdr_pop) begin
      status_pend_q <= status_req;
    end
  end

  // A code arriving with the header pop belongs to the next STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_acc_q <= RESP_OK;
    end else if (status_hdr_pop) begin
      code_acc_q <= event_status ? event_code : RESP_OK;
    end else if (event_status) begin
      code_acc_q <= worse_code(code_acc_q, event_code);
    end
  end

  // ==========================================================================
  // Transmit slots
  // ==========================================================================

  tx_slot_t                             tx_slot_q    [TxSlots];
  logic     [MaxReadLen-1:0][RingW-1:0] tx_data_q    [TxSlots];
  logic                                 slot_alloc;
  logic                                 slot_release;
  tx_slot_t                             slot_new;
  tx_slot_t                             head_slot;
  logic     [    TxIdxW-1:0]            head_idx;
  logic                                 head_ready;
  logic                                 tx_empty;

  assign slot_alloc = slot_free && (do_nack || do_read);
  assign head_idx   = tx_rd_ptr_q[TxIdxW-1:0];
  assign head_slot  = tx_slot_q[head_idx];
  assign tx_empty   = (tx_wr_ptr_q == tx_rd_ptr_q);
  assign head_ready = !tx_empty && head_slot.ready;

  always_comb begin
    slot_new = '0;
    slot_new.code = RESP_OK;
    slot_new.kind = do_read ? SLOT_RDATA : SLOT_NACK;
    slot_new.seq = head_hdr.seq;
    slot_new.len = (do_read && read_len_ok) ? head_hdr.len[ReadLenW-1:0] : '0;
    slot_new.ready = do_nack;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_wr_ptr_q <= '0;
    end else if (slot_alloc) begin
      tx_wr_ptr_q <= tx_wr_ptr_q + TxPtrW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_rd_ptr_q <= '0;
    end else if (slot_release) begin
      tx_rd_ptr_q <= tx_rd_ptr_q + TxPtrW'(1);
    end
  end

  // Slot fields; read data and code land two cycles after the decision
  for (genvar slot = 0; slot < TxSlots; slot++) begin : g_slot
    logic alloc_here;
    logic fill_here;

    assign alloc_here = slot_alloc && (tx_wr_ptr_q[TxIdxW-1:0] == TxIdxW'(slot));
    assign fill_here = event_c_q.valid && event_c_q.read && event_c_q.has_slot &&
        (event_c_q.slot == TxIdxW'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_slot_q[slot] <= '0;
      end else if (alloc_here) begin
        tx_slot_q[slot] <= slot_new;
      end else if (fill_here) begin
        tx_slot_q[slot].ready <= 1'b1;
        tx_slot_q[slot].code  <= event_c_q.read_present ? ep_link_rd_code : RESP_BAD_LEN;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_here) begin
        tx_data_q[slot] <= event_c_q.read_present ? ep_link_rd_data : '0;
      end
    end
  end

  // ==========================================================================
  // Transmit sequencing
  // ==========================================================================

  tx_state_e                tx_state_q;
  logic       [TxWordW-1:0] tx_word_q;
  logic       [   CrcW-1:0] tx_crc_q;
  logic       [  RingW-1:0] tx_payload_q;
  resp_code_e               tx_status_code_q;

  logic                     tx_pop;
  logic                     offer_slot;
  logic                     offer_status;
  pkt_hdr_t                 tx_hdr;
  resp_addr_t               tx_resp_addr;
  resp_code_e               tx_code;
  logic                     tx_trailer;
  logic       [  RingW-1:0] tx_data;
  logic       [  RingW-1:0] tx_payload_d;
  logic       [TxWordW-1:0] slot_trailer_word;
  logic       [TxWordW-1:0] slot_trailer_word_q;
  resp_code_e               slot_code_q;

  assign offer_slot = (tx_state_q == TX_IDLE) && head_ready;
  assign offer_status = (tx_state_q == TX_IDLE) && tx_empty && status_pend_q;
  assign tx_pop = node_ep_tx_ready && ep_node_tx_flit.valid;
  assign status_hdr_pop = tx_pop && offer_status;
  assign slot_trailer_word = TxWordW'(head_slot.len) + TxWordW'(1);

  // Header of the packet about to start
  always_comb begin
    tx_resp_addr = '0;
    tx_resp_addr.gack = group_ack_q;
    tx_hdr = '0;
    tx_hdr.dst = HostNode;
    tx_hdr.src = ep_id;
    if (offer_slot && (head_slot.kind == SLOT_RDATA)) begin
      tx_hdr.op  = OP_RDATA;
      tx_hdr.seq = head_slot.seq;
      tx_hdr.len = LenW'(head_slot.len);
    end else if (offer_slot) begin
      tx_hdr.op   = OP_NACK;
      tx_hdr.seq  = ack_q;
      tx_hdr.addr = tx_resp_addr;
    end else begin
      tx_hdr.op   = OP_STATUS;
      tx_hdr.seq  = ack_q;
      tx_hdr.len  = LenW'(1);
      tx_hdr.addr = tx_resp_addr;
    end
  end

  always_comb begin
    unique case (tx_state_q)
      TX_SLOT: begin
        tx_trailer = (tx_word_q == slot_trailer_word_q);
        tx_code = slot_code_q;
      end
      TX_STATUS: begin
        tx_trailer = (tx_word_q == TxWordW'(2));
        tx_code = tx_status_code_q;
      end
      default: begin
        tx_trailer = 1'b0;
        tx_code = RESP_OK;
      end
    endcase
  end

  always_comb begin
    if (tx_state_q == TX_IDLE) begin
      tx_data = tx_hdr;
    end else if (tx_trailer) begin
      tx_data = {tx_code, crc16_step(tx_crc_q, {tx_code, {CrcW{1'b0}}}, RespCodeW)};
    end else begin
      tx_data = tx_payload_q;
    end
  end

  always_comb begin
    ep_node_tx_flit.valid = offer_slot || offer_status || (tx_state_q != TX_IDLE);
    ep_node_tx_flit.sop   = (tx_state_q == TX_IDLE);
    ep_node_tx_flit.eop   = tx_trailer;
    ep_node_tx_flit.data  = tx_data;
  end

  assign slot_release = tx_pop && (tx_state_q == TX_SLOT) && tx_trailer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state_q <= TX_IDLE;
      tx_word_q  <= '0;
    end else if (tx_pop) begin
      if (tx_trailer) begin
        tx_state_q <= TX_IDLE;
        tx_word_q  <= '0;
      end else begin
        if (offer_slot) begin
          tx_state_q <= TX_SLOT;
        end else if (offer_status) begin
          tx_state_q <= TX_STATUS;
        end
        tx_word_q <= tx_word_q + TxWordW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_crc_q <= CrcInit;
    end else if (tx_pop && !tx_trailer) begin
      tx_crc_q <= crc16_step(ep_node_tx_flit.sop ? CrcInit : tx_crc_q, tx_data, RingW);
    end
  end

  // Each pop loads the payload word that follows it, which keeps the slot and
  // word select out of the CRC path. A word loaded ahead of a trailer is unused.
  always_comb begin
    if (tx_state_q == TX_SLOT) begin
      tx_payload_d = tx_data_q[head_idx][tx_word_q[1:0]];
    end else if (offer_slot) begin
      tx_payload_d = tx_data_q[head_idx][0];
    end else begin
      tx_payload_d = ep_link_status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_payload_q <= '0;
    end else if (tx_pop) begin
      tx_payload_q <= tx_payload_d;
    end
  end

  // The head slot stays put until its trailer leaves, so its length and code
  // are held from the header on. This keeps the slot select out of the
  // trailer and CRC paths.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_trailer_word_q <= '0;
      slot_code_q         <= RESP_OK;
    end else if (tx_pop && offer_slot) begin
      slot_trailer_word_q <= slot_trailer_word;
      slot_code_q         <= head_slot.code;
    end
  end

  // STATUS fields are taken when its header leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_status_code_q <= RESP_OK;
    end else if (status_hdr_pop) begin
      tx_status_code_q <= code_acc_q;
    end
  end

endmodule
