// ============================================================================
// jlb_req_len_mon.sv
// Length and framing rules of one request channel
// ============================================================================

// The host frames a request by the length in its command beat and ignores
// the last flag. A requester marks its own last beat, so the two framings
// agree when last falls exactly on the beat that the length predicts.
module jlb_req_len_mon
  import jlb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             req_valid,
    input logic             req_ready,
    input logic             req_last,
    input logic [RingW-1:0] req_data
);

  logic            fire;
  logic            in_request_q;
  logic [LenW-1:0] beats_left_q;
  chan_cmd_t       cmd;

  assign fire = req_valid && req_ready;
  assign cmd  = chan_cmd_t'(req_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_request_q <= 1'b0;
      beats_left_q <= '0;
    end else if (fire) begin
      if (!in_request_q) begin
        in_request_q <= (cmd.op == OP_WRITE) && (cmd.len != '0);
        beats_left_q <= (cmd.op == OP_WRITE) ? cmd.len : '0;
      end else begin
        in_request_q <= (beats_left_q != LenW'(1));
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n && fire && !in_request_q) begin
      a_cmd_op : assert ((cmd.op == OP_WRITE) || (cmd.op == OP_READ));
      a_write_len :
      assert ((cmd.op != OP_WRITE) || ((cmd.len != '0) && (cmd.len <= LenW'(MaxPayload))));
      a_read_len :
      assert ((cmd.op != OP_READ) || ((cmd.len != '0) && (cmd.len <= LenW'(MaxReadLen))));
      a_last_first : assert (req_last == (cmd.op != OP_WRITE));
    end
    if (rst_n && fire && in_request_q) begin
      a_last_payload : assert (req_last == (beats_left_q == LenW'(1)));
    end
  end

endmodule
