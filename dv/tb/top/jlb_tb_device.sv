// ============================================================================
// jlb_tb_device.sv
// jlb_top with its bus, security and domain models
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_device
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    // Second device on the same inputs with a key of its own
    parameter bit          Twin            = 1'b0,
    // Reset values of the repair table base and automatic repair enables
    parameter logic [31:0] RepairBaseReset = '0,
    parameter logic [ 3:0] RepairAutoReset = '0,
    // Domains whose scan enable settles in one clk period
    parameter logic [ 3:0] ScanEnOneCycle  = 4'hF
) (
    input logic clk,
    input logic tck,
    input logic por_n,
    input logic rst_n,
    input logic trst_n
);

  localparam int unsigned NumRandom = 32;

  // ==========================================================================
  // Device
  // ==========================================================================

`define JLB_TB_IN(type, name) type name;
`define JLB_TB_OUT(type, name) type name;
`include "jlb_tb_device_ports.svh"
`undef JLB_TB_IN
`undef JLB_TB_OUT

  // The gate-level file list defines JLB_GATE_LEVEL and brings the netlist
  // wrapper, which offers the probe points of the RTL, some of them idle.
`ifdef JLB_GATE_LEVEL
`define JLB_TB_TOP jlb_gl_top
  `JLB_TB_TOP u_dut (.*);
`else
`define JLB_TB_TOP jlb_top
  `JLB_TB_TOP #(
      .RepairBaseReset(RepairBaseReset),
      .RepairAutoReset(RepairAutoReset),
      .ScanEnOneCycle (ScanEnOneCycle)
  ) u_dut (.*);
`endif

  // Outputs of the twin are its own, its inputs those of the device above
  if (Twin) begin : gen_twin
`define JLB_TB_IN(type, name)
`define JLB_TB_OUT(type, name) type name;
`include "jlb_tb_device_ports.svh"
`undef JLB_TB_IN
`undef JLB_TB_OUT

    logic [79:0] otp_key;

    `JLB_TB_TOP u_dut (.*);
  end

`undef JLB_TB_TOP

  // ==========================================================================
  // Bus models
  // ==========================================================================

  jlb_tb_apb_driver u_apb (.*);

  jlb_tb_axi_mem u_mem (.*);

  jlb_tb_fault_collector u_fc (.*);

  jlb_tb_jtag u_jtag (.*);

  // ==========================================================================
  // OTP, TRNG and idle inputs
  // ==========================================================================

  // The bench sets otp_key and the first trng_data at time zero and may load
  // trng_words. Without words the TRNG gives random ones.
  logic        [63:0] trng_words [$];
  logic        [63:0] trng_taken [$];
  int unsigned        trng_next = 0;

  function automatic logic [63:0] trng_word();
    logic [63:0] word;

    if (trng_words.size() == 0) return {$urandom, $urandom};
    word = trng_words[trng_next];
    trng_next = (trng_next + 1) % trng_words.size();
    return word;
  endfunction

  assign otp_key_valid = 1'b1;
  assign trng_valid = 1'b1;

  always @(posedge clk) begin
    if (trng_valid && trng_ready) trng_taken.push_back(trng_data);
    if (trng_ready) trng_data <= trng_word();
  end

  initial begin
    key_on     = 1'b0;
    key_off    = 1'b0;
    abort_req  = 1'b0;
    dom_pwr_on = '1;
  end

  // ==========================================================================
  // Domains
  // ==========================================================================

  // Settings are written by the bench at time zero, so their defaults are
  // given as initial values rather than by an initial block.
  int unsigned                                 plant_kind       = 1;
  int unsigned                                 plant_chain_len  = 8;
  string                                       plant_dir        = ".";
  bit                                          plants_loaded    = 1'b0;
  int unsigned                                 rst_stuck_mask   = 0;
  int unsigned                                 iso_delay        [NumDomains] = '{2, 3, 4, 5};
  int unsigned                                 rst_delay        [NumDomains] = '{4, 6, 8, 10};
  int unsigned                                 monitor_cycles   [NumDomains] = '{default: 0};
  int unsigned                                 monitor_patterns [NumDomains] = '{default: 0};
  logic        [NumDomains-1:0]                monitor_launch_shift = '0;
  int unsigned                                 monitor_length   [NumDomains] = '{default: 0};
  logic        [NumDomains-1:0]                fault_enable     = '0;
  int unsigned                                 fault_net        [NumDomains] = '{default: 0};
  logic        [NumDomains-1:0]                fault_value      = '0;
  logic        [NumDomains-1:0]                fault_transition = '0;
  logic        [NumDomains-1:0]                chain_fault_enable = '0;
  int unsigned                                 chain_fault_chain [NumDomains] = '{default: 0};
  int unsigned                                 chain_fault_flop  [NumDomains] = '{default: 0};
  logic        [NumDomains-1:0][NumRandom-1:0] random_in;

  logic        [NumDomains-1:0]                gclk;
  logic        [NumDomains-1:0]                domain_reset_p;
  logic        [NumDomains-1:0]                isolated;
  logic        [NumDomains-1:0][NumChains-1:0] gates_scan_out;
  logic        [NumDomains-1:0][NumChains-1:0] chains_scan_out;

  // Counters of the models
  int unsigned                                 responder_errors [NumDomains];
  int unsigned                                 responder_resets [NumDomains];
  int unsigned                                 traffic_errors   [NumDomains];
  longint                                      traffic_words    [NumDomains];
  longint                                      stall_cycles     [NumDomains];
  longint                                      patterns_seen    [NumDomains];
  int unsigned                                 stall_max        [NumDomains];
  int unsigned                                 stall_pattern    [NumDomains];
  int unsigned                                 short_intervals  [NumDomains];
  int unsigned                                 monitor_errors   [NumDomains];
  int unsigned                                 delay_hits       [NumDomains];

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    jlb_tb_clock_gate u_gate (
        .clk   (clk),
        .enable(dom_clk_en[d]),
        .gclk  (gclk[d])
    );

    jlb_tb_iso_responder u_responder (
        .clk           (clk),
        .por_n         (por_n),
        .iso_delay     (iso_delay[d]),
        .rst_delay     (rst_delay[d]),
        .rst_stuck     (rst_stuck_mask[d]),
        .iso_req       (dom_iso_req[d]),
        .rst_req       (dom_rst_req[d]),
        .iso_ack       (dom_iso_ack[d]),
        .rst_ack       (dom_rst_ack[d]),
        .domain_reset_p(domain_reset_p[d]),
        .isolated      (isolated[d])
    );

    jlb_tb_traffic u_traffic (
        .gclk          (gclk[d]),
        .por_n         (por_n),
        .isolated      (isolated[d]),
        .domain_reset_p(domain_reset_p[d])
    );

    jlb_tb_plant_gates #(
        .NumChains(NumChains),
        .NumRandom(NumRandom)
    ) u_plant (
        .clk             (clk),
        .gclk            (gclk[d]),
        .active          (dom_iso_req[d] && plant_kind == 0),
        .scan_en         (dom_scan_en[d]),
        .scan_in         (dom_scan_in[d]),
        .random_in       (random_in[d]),
        .scan_out        (gates_scan_out[d]),
        .fault_enable    (fault_enable[d]),
        .fault_net       (fault_net[d]),
        .fault_value     (fault_value[d]),
        .fault_transition(fault_transition[d])
    );

    jlb_tb_plant_chains #(
        .NumChains(NumChains),
        .MaxLen   (256)
    ) u_chains (
        .gclk        (gclk[d]),
        .active      (dom_iso_req[d] && plant_kind == 1),
        .chain_len   (plant_chain_len),
        .scan_en     (dom_scan_en[d]),
        .scan_in     (dom_scan_in[d]),
        .fault_enable(chain_fault_enable[d]),
        .fault_chain (chain_fault_chain[d]),
        .fault_flop  (chain_fault_flop[d]),
        .scan_out    (chains_scan_out[d])
    );

    jlb_tb_domain_monitor u_monitor (
        .pattern_cycles   (monitor_cycles[d]),
        .patterns_expected(monitor_patterns[d]),
        .launch_shift     (monitor_launch_shift[d]),
        .chain_len        (monitor_length[d]),
        .clk              (clk),
        .rst_n            (rst_n),
        .dom_clk_en       (dom_clk_en[d]),
        .dom_scan_en      (dom_scan_en[d]),
        .dom_iso_req      (dom_iso_req[d]),
        .dom_rst_req      (dom_rst_req[d]),
        .dom_pwr_on       (dom_pwr_on[d])
    );

    jlb_tb_mem_domain u_memory (
        .clk       (clk),
        .gclk      (gclk[d]),
        .pwr_on    (dom_pwr_on[d]),
        .iso_req   (dom_iso_req[d]),
        .rst_req   (dom_rst_req[d]),
        .test_en   (dom_mem_test_en[d]),
        .sel       (dom_mem_sel[d]),
        .addr      (dom_mem_addr[d]),
        .we        (dom_mem_we[d]),
        .re        (dom_mem_re[d]),
        .wdata     (dom_mem_wdata[d]),
        .rdata     (dom_mem_rdata[d]),
        .rep_shift (dom_rep_shift[d]),
        .rep_update(dom_rep_update[d]),
        .rep_si    (dom_rep_si[d]),
        .rep_so    (dom_rep_so[d])
    );

    // The bus and chain rules hold from the first reset on, so a case that
    // runs no memory session checks that the ports stay quiet
    initial begin
      wait (por_n === 1'b0);
      @(posedge clk);
      u_memory.check_enable = 1'b1;
    end

    assign dom_scan_out[d]     = (plant_kind == 0) ? gates_scan_out[d] : chains_scan_out[d];

    assign responder_errors[d] = u_responder.errors;
    assign responder_resets[d] = u_responder.resets;
    assign traffic_errors[d]   = u_traffic.errors;
    assign traffic_words[d]    = u_traffic.words;
    assign stall_cycles[d]     = u_monitor.stall_cycles;
    assign patterns_seen[d]    = u_monitor.total_patterns;
    assign stall_max[d]        = u_monitor.max_extra;
    assign stall_pattern[d]    = u_monitor.max_extra_pattern;
    assign short_intervals[d]  = u_monitor.short_intervals;
    assign monitor_errors[d]   = u_monitor.errors;
    assign delay_hits[d]       = u_plant.delay_hits;

    initial begin
      wait (plants_loaded);
      if (plant_kind == 0) u_plant.load(plant_dir);
    end
  end

  function automatic string monitor_error(input int unsigned d);
    case (d)
      0: return gen_domain[0].u_monitor.first_error;
      1: return gen_domain[1].u_monitor.first_error;
      2: return gen_domain[2].u_monitor.first_error;
      default: return gen_domain[3].u_monitor.first_error;
    endcase
  endfunction

  // Flop state of one domain's gate plant from a file
  task automatic set_plant_state(input int unsigned d, input string path);
    case (d)
      0: gen_domain[0].u_plant.set_state(path);
      1: gen_domain[1].u_plant.set_state(path);
      2: gen_domain[2].u_plant.set_state(path);
      default: gen_domain[3].u_plant.set_state(path);
    endcase
  endtask

endmodule
