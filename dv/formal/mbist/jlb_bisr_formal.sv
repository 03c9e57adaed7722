// ============================================================================
// jlb_bisr_formal.sv
// Formal harness for the repair update strobe
// ============================================================================

// An 8-bit chain keeps the proof small. The controller has no logic that
// depends on the image length other than its width and the bit counter.
module jlb_bisr_formal #(
    parameter int unsigned ImageLen  = 8,
    parameter int unsigned ImageIdxW = 3
) (
    input logic                 clk,
    input logic [ ImageLen-1:0] image,
    input logic [ImageIdxW-1:0] len_m1,
    input logic                 clear_p,
    input logic                 start_p,
    input logic                 abort,
    input logic                 so
);

  localparam int unsigned CountW = ImageIdxW + 2;

  logic                 rst_n;
  logic                 busy;
  logic                 done_p;
  logic                 mismatch;
  logic                 updated;
  logic [ImageIdxW-1:0] first_mismatch;
  logic                 shift;
  logic                 si;
  logic                 update;

  jlb_bisr #(
      .ImageLen (ImageLen),
      .ImageIdxW(ImageIdxW)
  ) u_bisr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ep_bisr_image         (image),
      .ep_bisr_len_m1        (len_m1),
      .ep_bisr_clear_p       (clear_p),
      .ep_bisr_start_p       (start_p),
      .ep_bisr_abort         (abort),
      .bisr_ep_busy          (busy),
      .bisr_ep_done_p        (done_p),
      .bisr_ep_mismatch      (mismatch),
      .bisr_ep_updated       (updated),
      .bisr_ep_first_mismatch(first_mismatch),
      .dom_rep_shift         (shift),
      .dom_rep_si            (si),
      .dom_rep_update        (update),
      .dom_rep_so            (so)
  );

  // ==========================================================================
  // Reset in the first cycle, image and length held through a session
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  logic [ ImageLen-1:0] image_q;
  logic [ImageIdxW-1:0] len_m1_q;
  logic                 session_q = 1'b0;
  logic                 session_start;

  // The endpoint refuses image and length writes while a session is active
  assign session_start = started_q && start_p && !busy && !abort;

  always_ff @(posedge clk) begin
    if (session_start) begin
      image_q  <= image;
      len_m1_q <= len_m1;
    end
  end

  always_comb begin
    if (session_q) begin
      assume (image == image_q);
      assume (len_m1 == len_m1_q);
    end
    // The endpoint clears with the START, never inside a session
    if (session_q || busy) begin
      assume (!clear_p);
    end
  end

  // ==========================================================================
  // Readback seen at the chain ports
  // ==========================================================================

  logic [CountW-1:0] shifts_q = '0;
  logic              wrong_q = 1'b0;
  logic              aborted_q = 1'b0;
  logic [CountW-1:0] length;
  logic [CountW-1:0] check_index;

  assign length      = CountW'(len_m1_q) + 1'b1;
  assign check_index = shifts_q - length;

  always_ff @(posedge clk) begin
    if (session_start) begin
      session_q <= 1'b1;
      shifts_q  <= '0;
      wrong_q   <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      if (session_q && !busy && !update) begin
        session_q <= 1'b0;
      end
      if (shift) begin
        shifts_q <= shifts_q + 1'b1;
        // Shift cycle k of the second pass must return image bit k
        if (shifts_q >= length && so != image_q[check_index[ImageIdxW-1:0]]) begin
          wrong_q <= 1'b1;
        end
      end
      if (abort) begin
        aborted_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (update) begin
      assert (session_q);
      assert (!wrong_q);
      assert (!aborted_q);
      assert (shifts_q == CountW'(2) * length);
    end
    if (!session_q) begin
      assert (!update && !shift);
    end
  end

endmodule
