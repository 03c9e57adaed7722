// ============================================================================
// jlb_snet_node.sv
// Ring node with removal, group delivery, insertion and bypass
// ============================================================================

module jlb_snet_node
  import jlb_pkg::*;
#(
    parameter logic [NodeW-1:0] NodeId = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       dom_pwr_on,
    input  ring_flit_t ring_in_flit,
    output ring_flit_t ring_out_flit,
    output ring_flit_t node_ep_rx_flit,
    input  ring_flit_t ep_node_tx_flit,
    output logic       node_ep_tx_ready
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = FifoPtrW + 1;

  // ==========================================================================
  // Delivery and removal
  // ==========================================================================

  // Member mask bits of this node and of the nodes above it
  localparam logic [NodeW-1:0] MemberMask = NodeW'(32'd1 << NodeId);
  localparam logic [NodeW-1:0] AboveMask = ~NodeW'((32'd2 << NodeId) - 32'd1);

  // verilator lint_off UNUSEDSIGNAL
  pkt_hdr_t   in_hdr;  // only dst and op are needed to route
  // verilator lint_on UNUSEDSIGNAL
  logic       in_group;
  logic       in_unicast_hit;
  logic       in_group_hit;
  logic       in_group_last;
  logic       in_deliver_q;
  logic       in_remove_q;
  logic       in_deliver;
  logic       in_remove;
  logic       in_deliver_en;
  logic       in_pass;
  ring_flit_t node_ep_rx_flit_q;

  assign in_hdr         = pkt_hdr_t'(ring_in_flit.data);

  // The header comes straight from the upstream register. The highest-member
  // test is a constant mask of dst, which keeps the hop one gate level deeper.
  assign in_group       = is_group_op(in_hdr.op);
  assign in_unicast_hit = !in_group && (in_hdr.dst == NodeId);
  assign in_group_hit   = in_group && ((in_hdr.dst & MemberMask) != '0);
  assign in_group_last  = (in_hdr.dst & AboveMask) == '0;

  // The decision is taken at the header and held to the end of the packet
  always_comb begin
    in_deliver = in_deliver_q;
    in_remove  = in_remove_q;
    if (ring_in_flit.valid && ring_in_flit.sop) begin
      in_deliver = dom_pwr_on && (in_unicast_hit || in_group_hit);
      in_remove  = dom_pwr_on && (in_unicast_hit || (in_group_hit && in_group_last));
    end
  end

  assign in_deliver_en = ring_in_flit.valid && ring_in_flit.sop;
  assign in_pass = ring_in_flit.valid && !in_remove;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_deliver_q <= 1'b0;
      in_remove_q  <= 1'b0;
    end else if (in_deliver_en) begin
      in_deliver_q <= in_deliver;
      in_remove_q  <= in_remove;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_ep_rx_flit_q <= '0;
    end else begin
      node_ep_rx_flit_q <= ring_in_flit.valid && in_deliver ? ring_in_flit : '0;
    end
  end

  assign node_ep_rx_flit = node_ep_rx_flit_q;

  // ==========================================================================
  // Insertion FIFO
  // ==========================================================================

  ring_flit_t                  fifo_mem_q    [FifoDepth];
  logic       [  FifoPtrW-1:0] fifo_wr_ptr_q;
  logic       [  FifoPtrW-1:0] fifo_rd_ptr_q;
  logic       [FifoCountW-1:0] fifo_count_q;
  logic                        fifo_empty;
  logic                        fifo_push;
  logic                        fifo_pop;
  ring_flit_t                  fifo_head;

  assign fifo_empty = (fifo_count_q == '0);
  assign fifo_head  = fifo_mem_q[fifo_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
    end else if (fifo_push) begin
      fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q <= '0;
    end else if (fifo_pop) begin
      fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else if (fifo_push != fifo_pop) begin
      fifo_count_q <= fifo_push ? fifo_count_q + 1'b1 : fifo_count_q - 1'b1;
    end
  end

  // An entry is read only after it has been written, so it is not reset
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem_q[fifo_wr_ptr_q] <= ring_in_flit;
    end
  end

  // ==========================================================================
  // Output selection
  // ==========================================================================

  logic       insert_q;
  logic       insert_start;
  logic       insert_active;
  logic       insert_end;
  logic       insert_en;
  logic       out_packet_q;
  logic       out_packet_en;
  ring_flit_t ring_out_d;
  ring_flit_t ring_out_q;
  ring_flit_t insert_flit;

  // A new insertion needs a drained FIFO and a packet boundary at the output
  assign insert_start = !insert_q && dom_pwr_on && ep_node_tx_flit.valid &&
      ep_node_tx_flit.sop && fifo_empty && !out_packet_q;
  assign insert_active = insert_q || insert_start;

  // An endpoint reset in mid-packet ends the packet with a zero word, which
  // fails the CRC at the host, so the ring never carries an open packet.
  always_comb begin
    insert_flit = ep_node_tx_flit;
    if (!ep_node_tx_flit.valid) begin
      insert_flit = '{valid: 1'b1, sop: 1'b0, eop: 1'b1, data: '0};
    end
  end

  assign insert_end = insert_active && insert_flit.eop;
  assign insert_en  = insert_start || insert_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
    end else if (insert_en) begin
      insert_q <= !insert_end;
    end
  end

  assign node_ep_tx_ready = insert_active && ep_node_tx_flit.valid;

  always_comb begin
    ring_out_d = '0;
    fifo_push  = 1'b0;
    fifo_pop   = 1'b0;
    if (insert_active) begin
      ring_out_d = insert_flit;
      fifo_push  = in_pass;
    end else if (!fifo_empty) begin
      ring_out_d = fifo_head;
      fifo_pop   = 1'b1;
      fifo_push  = in_pass;
    end else if (in_pass) begin
      ring_out_d = ring_in_flit;
    end
  end

  assign out_packet_en = ring_out_d.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_packet_q <= 1'b0;
    end else if (out_packet_en) begin
      out_packet_q <= !ring_out_d.eop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_out_q <= '0;
    end else begin
      ring_out_q <= ring_out_d;
    end
  end

  assign ring_out_flit = ring_out_q;

endmodule
