// ============================================================================
// jlb_snet_host_rx.sv
// Response parser with CRC check
// ============================================================================

module jlb_snet_host_rx
  import jlb_pkg::*;
  import jlb_snet_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  ring_flit_t                    ring_host_flit,
    output logic         [NumDomains-1:0] rx_win_rsp_p,
    output host_rsp_t                     rx_win_rsp,
    output logic         [NumDomains-1:0] host_sched_status_valid,
    output status_word_t [NumDomains-1:0] host_sched_status,
    output logic                          host_regs_undeliverable_p
);

  // ==========================================================================
  // Input register
  // ==========================================================================

  ring_flit_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q <= '0;
    end else begin
      in_q <= ring_host_flit;
    end
  end

  // ==========================================================================
  // Packet capture
  // ==========================================================================

  logic                                   in_packet_q;
  pkt_hdr_t                               header_q;
  // verilator lint_off UNUSEDSIGNAL
  resp_addr_t                             resp_addr;  // reserved bits are not checked
  // verilator lint_on UNUSEDSIGNAL
  logic       [      LenW-1:0]            count_q;
  logic                                   overrun_q;
  logic       [      CrcW-1:0]            crc_q;
  logic       [MaxReadLen-1:0][RingW-1:0] payload_q;
  logic       [      CrcW-1:0]            crc_header;
  logic       [      CrcW-1:0]            crc_next;
  logic       [      CrcW-1:0]            crc_word;
  logic       [      CrcW-1:0]            crc_trailer;
  logic                                   word_header;
  logic                                   word_payload;
  logic                                   word_trailer;
  pkt_trl_t                               trailer;

  assign word_header  = in_q.valid && in_q.sop;
  assign word_payload = in_q.valid && !in_q.sop && !in_q.eop && in_packet_q;
  assign word_trailer = in_q.valid && !in_q.sop && in_q.eop && in_packet_q;
  assign trailer      = pkt_trl_t'(in_q.data);

  // Both seeds are computed and the result is selected, so that the framing
  // bits drive 16 flop inputs instead of every term of the CRC tree
  jlb_crc16 #(
      .Bits(RingW)
  ) u_crc_header (
      .crc_in (CrcInit),
      .data_in(in_q.data),
      .crc_out(crc_header)
  );

  jlb_crc16 #(
      .Bits(RingW)
  ) u_crc_word (
      .crc_in (crc_q),
      .data_in(in_q.data),
      .crc_out(crc_next)
  );

  assign crc_word = word_header ? crc_header : crc_next;

  jlb_crc16 #(
      .Bits(RingW / 2)
  ) u_crc_trailer (
      .crc_in (crc_q),
      .data_in(in_q.data),
      .crc_out(crc_trailer)
  );

  // A header that is also an end of packet is malformed and dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (word_header || word_trailer) begin
      in_packet_q <= word_header && !in_q.eop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
    end else if (word_header) begin
      header_q <= pkt_hdr_t'(in_q.data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      overrun_q <= 1'b0;
    end else if (word_header) begin
      count_q   <= '0;
      overrun_q <= 1'b0;
    end else if (word_payload) begin
      count_q   <= count_q + 1'b1;
      overrun_q <= overrun_q || (count_q == '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (word_header || word_payload) begin
      crc_q <= crc_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= '0;
    end else if (word_header) begin
      payload_q <= '0;
    end else begin
      for (int w = 0; w < MaxReadLen; w++) begin
        if (word_payload && count_q == LenW'(w)) begin
          payload_q[w] <= in_q.data;
        end
      end
    end
  end

  // ==========================================================================
  // Trailer check
  // ==========================================================================

  logic good;
  logic to_host;
  logic form_ok;

  assign to_host   = (header_q.dst == HostNode);
  assign resp_addr = resp_addr_t'(header_q.addr);

  always_comb begin
    unique case (header_q.op)
      OP_STATUS: form_ok = (header_q.len == LenW'(1));
      OP_NACK:   form_ok = (header_q.len == '0);
      OP_RDATA:  form_ok = (header_q.len != '0) && (header_q.len <= LenW'(MaxReadLen));
      default:   form_ok = 1'b0;
    endcase
  end

  assign good = word_trailer && to_host && form_ok && !overrun_q &&
      (count_q == header_q.len) && (header_q.src < NodeW'(NumDomains)) &&
      (crc_trailer == trailer.crc);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic         [NumDomains-1:0] rsp_p_q;
  host_rsp_t                     rsp_q;
  logic         [NumDomains-1:0] status_valid_q;
  status_word_t [NumDomains-1:0] status_q;
  logic                          undeliverable_q;
  logic         [   DomIdxW-1:0] src_dom;

  assign src_dom = header_q.src[DomIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_p_q <= '0;
    end else begin
      rsp_p_q <= '0;
      rsp_p_q[src_dom] <= good;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else if (good) begin
      rsp_q.op    <= header_q.op;
      rsp_q.src   <= src_dom;
      rsp_q.seq   <= header_q.seq;
      rsp_q.gack  <= resp_addr.gack;
      rsp_q.code  <= trailer.code;
      rsp_q.rdata <= payload_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q <= '0;
    end else begin
      status_valid_q <= '0;
      status_valid_q[src_dom] <= good && (header_q.op == OP_STATUS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (good && header_q.op == OP_STATUS) begin
      status_q[src_dom] <= status_word_t'(payload_q[0]);
    end
  end

  // A group packet whose last member is powered down comes back and is
  // dropped without a report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undeliverable_q <= 1'b0;
    end else begin
      undeliverable_q <= word_trailer && !to_host && !is_group_op(header_q.op);
    end
  end

  assign rx_win_rsp_p              = rsp_p_q;
  assign rx_win_rsp                = rsp_q;
  assign host_sched_status_valid   = status_valid_q;
  assign host_sched_status         = status_q;
  assign host_regs_undeliverable_p = undeliverable_q;

endmodule
