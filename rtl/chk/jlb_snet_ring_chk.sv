// ============================================================================
// jlb_snet_ring_chk.sv
// Ring delivery assertions at the endpoint link layer
// ============================================================================

module jlb_snet_ring_chk
  import jlb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [NodeW-1:0] ep_id,
    input ring_flit_t       node_ep_rx_flit,
    input logic             desc_push,
    input logic             decide,
    input logic             slot_free,
    input logic             write_words,
    input logic [ SeqW-1:0] expected_q,
    input logic [ SeqW-1:0] group_expected_q
);

  // ==========================================================================
  // Reference receive framing and CRC
  // ==========================================================================

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth) + 1;

  typedef struct packed {
    pkt_hdr_t        hdr;
    logic [LenW-1:0] words;
    logic            crc_good;
  } ref_pkt_t;

  logic            open_q;
  logic [CrcW-1:0] crc_q;
  pkt_hdr_t        hdr_q;
  logic [LenW-1:0] words_q;
  logic            first;
  logic            middle;
  logic            last;
  ref_pkt_t        arrived;

  assign first  = node_ep_rx_flit.valid && node_ep_rx_flit.sop && !node_ep_rx_flit.eop;
  assign middle = node_ep_rx_flit.valid && !node_ep_rx_flit.sop && !node_ep_rx_flit.eop;
  assign last   = node_ep_rx_flit.valid && !node_ep_rx_flit.sop && node_ep_rx_flit.eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      crc_q   <= CrcInit;
      hdr_q   <= '0;
      words_q <= '0;
    end else if (first) begin
      open_q  <= 1'b1;
      crc_q   <= crc16_step(CrcInit, node_ep_rx_flit.data, RingW);
      hdr_q   <= pkt_hdr_t'(node_ep_rx_flit.data);
      words_q <= '0;
    end else if (middle && open_q) begin
      crc_q <= crc16_step(crc_q, node_ep_rx_flit.data, RingW);
      if (words_q != '1) words_q <= words_q + 1'b1;
    end else if (last) begin
      open_q <= 1'b0;
    end
  end

  always_comb begin
    arrived.hdr = hdr_q;
    arrived.words = words_q;
    arrived.crc_good = open_q &&
        (crc16_step(crc_q, node_ep_rx_flit.data, RespCodeW) == node_ep_rx_flit.data[CrcW-1:0]);
  end

  // ==========================================================================
  // Reference packet queue, in step with the descriptor queue
  // ==========================================================================

  ref_pkt_t            queue_q[Depth];
  logic     [PtrW-1:0] wr_ptr_q;
  logic     [PtrW-1:0] rd_ptr_q;
  ref_pkt_t            head;

  assign head = queue_q[rd_ptr_q[PtrW-2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      for (int i = 0; i < Depth; i++) queue_q[i] <= '0;
    end else begin
      if (desc_push) begin
        queue_q[wr_ptr_q[PtrW-2:0]] <= arrived;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (decide) rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  // ==========================================================================
  // Reference expected sequence number
  // ==========================================================================

  logic            good;
  logic            group_good;
  logic            due_write;
  logic            due_read;
  logic            due_sync;
  logic            due_gwrite;
  logic            due_gsync;
  logic [SeqW-1:0] ref_expected_q;
  logic [SeqW-1:0] ref_group_expected_q;
  logic            ref_synced_q;
  logic            ref_group_synced_q;

  assign good = decide && head.crc_good && (head.hdr.dst == ep_id);
  assign group_good = decide && head.crc_good && ((head.hdr.dst & (NodeW'(1) << ep_id)) != '0);
  assign due_gsync = group_good && (head.hdr.op == OP_GSYNC) && (head.words == '0);
  assign due_gwrite = group_good && ref_group_synced_q && (head.hdr.op == OP_GWRITE) &&
      (head.words == head.hdr.len) && (head.hdr.seq == ref_group_expected_q);
  assign due_sync = good && (head.hdr.op == OP_SYNC) && (head.words == '0);
  assign due_write = good && ref_synced_q && (head.hdr.op == OP_WRITE) && (head.words == head.hdr.len) &&
      (head.hdr.seq == ref_expected_q);
  assign due_read = good && ref_synced_q && (head.hdr.op == OP_READ) && (head.words == '0) &&
      (head.hdr.seq == ref_expected_q) && slot_free;

  // Requests of a stream are taken only after its first SYNC or GSYNC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_synced_q <= 1'b0;
    end else if (due_sync) begin
      ref_synced_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_group_synced_q <= 1'b0;
    end else if (due_gsync) begin
      ref_group_synced_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_expected_q <= '0;
    end else if (due_sync) begin
      ref_expected_q <= head.hdr.seq + 1'b1;
    end else if (due_write || due_read) begin
      ref_expected_q <= ref_expected_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_group_expected_q <= '0;
    end else if (due_gsync) begin
      ref_group_expected_q <= head.hdr.seq + 1'b1;
    end else if (due_gwrite) begin
      ref_group_expected_q <= ref_group_expected_q + 1'b1;
    end
  end

  // ==========================================================================
  // Ring delivery
  // ==========================================================================

  a_ring_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr_q - rd_ptr_q) <= PtrW'(Depth))
  else $error("reference packet queue out of step with the descriptors");

  a_apply_own_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_words |-> (good && (head.hdr.op == OP_WRITE)) || (group_good && (head.hdr.op == OP_GWRITE)))
  else $error("endpoint %0d applied a write not addressed to it or with a bad CRC", ep_id);

  a_apply_after_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_words |-> ((head.hdr.op == OP_GWRITE) ? ref_group_synced_q : ref_synced_q))
  else $error("endpoint %0d applied a write before its stream was synchronized", ep_id);

  a_apply_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_words |-> (head.hdr.seq == ((head.hdr.op == OP_GWRITE) ?
      ref_group_expected_q : ref_expected_q)))
  else $error("endpoint %0d applied seq %0d out of order", ep_id, head.hdr.seq);

  a_apply_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (due_write || due_gwrite) && (head.hdr.len != '0) |-> write_words)
  else $error("endpoint %0d did not apply the write it expected", ep_id);

  a_expected_seq :
  assert property (@(posedge clk) disable iff (!rst_n) expected_q == ref_expected_q)
  else $error("endpoint %0d expects seq %0d, reference %0d", ep_id, expected_q, ref_expected_q);

  a_group_expected_seq :
  assert property (@(posedge clk) disable iff (!rst_n) group_expected_q == ref_group_expected_q)
  else $error("endpoint %0d expects group seq %0d, reference %0d", ep_id, group_expected_q,
              ref_group_expected_q);

endmodule

bind jlb_ep_link jlb_snet_ring_chk u_jlb_snet_ring_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ep_id          (ep_id),
    .node_ep_rx_flit(node_ep_rx_flit),
    .desc_push      (desc_push),
    .decide         (decide),
    .slot_free      (slot_free),
    .write_words    (write_words),
    .expected_q     (expected_q),
    .group_expected_q(group_expected_q)
);
