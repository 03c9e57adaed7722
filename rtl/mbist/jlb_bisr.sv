// ============================================================================
// jlb_bisr.sv
// Repair chain load, readback and update
// ============================================================================

module jlb_bisr
  import jlb_pkg::*;
#(
    parameter int unsigned ImageLen  = RepairLenMax,
    parameter int unsigned ImageIdxW = RepairLenW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [ ImageLen-1:0] ep_bisr_image,
    input  logic [ImageIdxW-1:0] ep_bisr_len_m1,
    input  logic                 ep_bisr_clear_p,
    input  logic                 ep_bisr_start_p,
    input  logic                 ep_bisr_abort,
    output logic                 bisr_ep_busy,
    output logic                 bisr_ep_done_p,
    output logic                 bisr_ep_mismatch,
    output logic                 bisr_ep_updated,
    output logic [ImageIdxW-1:0] bisr_ep_first_mismatch,
    output logic                 dom_rep_shift,
    output logic                 dom_rep_si,
    output logic                 dom_rep_update,
    input  logic                 dom_rep_so
);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_LOAD  = 3'd1,
    ST_FIRST = 3'd2,
    ST_CHECK = 3'd3,
    ST_TAIL  = 3'd4
  } state_e;

  // Cycles from the last shift to the cycle before the update
  localparam logic [1:0] TailCycles = 2'd2;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  state_e                 state_q;
  logic   [ImageIdxW-1:0] bit_q;
  logic   [          1:0] tail_q;
  logic                   pass_end;
  logic                   shifting;

  assign shifting = (state_q == ST_FIRST) || (state_q == ST_CHECK);
  assign pass_end = shifting && (bit_q == ep_bisr_len_m1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      bit_q   <= '0;
      tail_q  <= '0;
    end else if (ep_bisr_abort) begin
      state_q <= ST_IDLE;
      bit_q   <= '0;
      tail_q  <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (ep_bisr_start_p) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_q <= ST_FIRST;
          bit_q   <= '0;
        end
        ST_FIRST: begin
          if (pass_end) begin
            state_q <= ST_CHECK;
            bit_q   <= '0;
          end else begin
            bit_q <= bit_q + 1'b1;
          end
        end
        ST_CHECK: begin
          if (pass_end) begin
            state_q <= ST_TAIL;
            tail_q  <= TailCycles;
          end else begin
            bit_q <= bit_q + 1'b1;
          end
        end
        ST_TAIL: begin
          if (tail_q == '0) begin
            state_q <= ST_IDLE;
          end else begin
            tail_q <= tail_q - 1'b1;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Serial image
  // ==========================================================================

  // Stage n-1 takes the serial input and passes it down, so bit k goes in at
  // shift cycle k for stage i to hold bit i. The check pass returns the bits
  // in that same order, so the bit sent is also the bit expected back.
  //
  // The image is read from the endpoint register, which refuses writes while
  // the session is active. The bit of the next shift cycle is selected one
  // cycle ahead, so the wide mux ends in a flop.
  logic                 image_bit_q;
  logic                 reload;
  logic [ImageIdxW-1:0] bit_next;

  assign reload   = (state_q == ST_LOAD) || ((state_q == ST_FIRST) && pass_end);
  assign bit_next = bit_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_bit_q <= 1'b0;
    end else if (reload) begin
      image_bit_q <= ep_bisr_image[0];
    end else if (shifting) begin
      image_bit_q <= ep_bisr_image[bit_next];
    end
  end

  // ==========================================================================
  // Chain ports
  // ==========================================================================

  logic shift_q;
  logic si_q;
  logic update_q;
  logic update_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= 1'b0;
      si_q    <= 1'b0;
    end else if (ep_bisr_abort) begin
      shift_q <= 1'b0;
      si_q    <= 1'b0;
    end else if (shifting || shift_q) begin
      shift_q <= shifting;
      si_q    <= shifting && image_bit_q;
    end
  end

  // ==========================================================================
  // Readback compare
  // ==========================================================================

  // The serial output is registered, so each expected bit is compared one
  // cycle after its shift cycle at the port.
  logic                 port_check_q;
  logic                 port_expect_q;
  logic [ImageIdxW-1:0] port_bit_q;
  logic                 compare_q;
  logic                 compare_expect_q;
  logic [ImageIdxW-1:0] compare_bit_q;
  logic                 so_q;
  logic                 mismatch_q;
  logic [ImageIdxW-1:0] first_q;
  logic                 bit_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_check_q <= 1'b0;
      compare_q    <= 1'b0;
    end else if (ep_bisr_abort) begin
      port_check_q <= 1'b0;
      compare_q    <= 1'b0;
    end else begin
      port_check_q <= (state_q == ST_CHECK);
      compare_q    <= port_check_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_CHECK) begin
      port_expect_q <= image_bit_q;
      port_bit_q    <= bit_q;
    end
    if (port_check_q) begin
      compare_expect_q <= port_expect_q;
      compare_bit_q    <= port_bit_q;
      so_q             <= dom_rep_so;
    end
  end

  assign bit_wrong = compare_q && (so_q != compare_expect_q) && !ep_bisr_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
      first_q    <= '0;
    end else if (ep_bisr_clear_p) begin
      mismatch_q <= 1'b0;
      first_q    <= '0;
    end else if (bit_wrong && !mismatch_q) begin
      mismatch_q <= 1'b1;
      first_q    <= compare_bit_q;
    end
  end

  // ==========================================================================
  // Update and done
  // ==========================================================================

  logic done_q;
  logic updated_q;
  logic busy_q;
  logic finish;

  assign finish      = (state_q == ST_TAIL) && (tail_q == '0) && !ep_bisr_abort;
  assign update_next = finish && !mismatch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
      done_q   <= 1'b0;
      busy_q   <= 1'b0;
    end else begin
      update_q <= update_next;
      done_q <= finish;
      busy_q   <= !ep_bisr_abort && !finish &&
          (((state_q == ST_IDLE) && ep_bisr_start_p) || (state_q != ST_IDLE));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updated_q <= 1'b0;
    end else if (ep_bisr_clear_p) begin
      updated_q <= 1'b0;
    end else if (update_next) begin
      updated_q <= 1'b1;
    end
  end

  assign bisr_ep_busy           = busy_q;
  assign bisr_ep_done_p         = done_q;
  assign bisr_ep_mismatch       = mismatch_q;
  assign bisr_ep_updated        = updated_q;
  assign bisr_ep_first_mismatch = first_q;
  assign dom_rep_shift          = shift_q;
  assign dom_rep_si             = si_q;
  assign dom_rep_update         = update_q;

endmodule
