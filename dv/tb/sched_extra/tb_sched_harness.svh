// ============================================================================
// tb_sched_harness.svh
// Scheduler harness shared by the scheduler testbenches
// ============================================================================

// The including bench sets ReadGap, the idle cycles of the memory after each
// burst, and ScanEnOneCycle, the domains whose scan enable settles in one
// cycle, and drives the inputs that this file leaves as plain signals.

// ==========================================================================
// Clock, reset and DUT
// ==========================================================================

localparam int unsigned WatchdogCycles = 200000;

logic                                        clk;
logic                                        rst_n;
logic                                        axi_arvalid;
logic                                        axi_arready;
logic            [    AxiIdW-1:0]            axi_arid;
logic            [  AxiAddrW-1:0]            axi_araddr;
logic            [           7:0]            axi_arlen;
logic            [           2:0]            axi_arsize;
logic            [           1:0]            axi_arburst;
logic                                        axi_arlock;
logic            [           3:0]            axi_arcache;
logic            [           2:0]            axi_arprot;
logic            [           3:0]            axi_arqos;
logic                                        axi_rvalid;
logic                                        axi_rready;
logic            [  AxiDataW-1:0]            axi_rdata;
logic            [           1:0]            axi_rresp;
logic                                        axi_rlast;
logic            [NumDomains-1:0]            chan_host_req_valid;
logic            [NumDomains-1:0]            chan_host_req_last;
logic            [NumDomains-1:0][RingW-1:0] chan_host_req_data;
logic            [NumDomains-1:0]            host_chan_req_ready;
logic            [NumDomains-1:0]            host_chan_cpl_valid;
chan_cpl_t       [NumDomains-1:0]            host_chan_cpl;
logic            [NumDomains-1:0]            host_sched_status_valid;
status_word_t    [NumDomains-1:0]            host_sched_status;
logic            [NumDomains-1:0]            host_sched_idle;
logic                                        group_host_req_valid;
logic                                        host_group_req_ready;
logic                                        group_host_req_last;
logic            [     RingW-1:0]            group_host_req_data;
logic                                        host_group_cpl_valid;
chan_cpl_t                                   host_group_cpl;
logic                                        host_sched_group_idle;
logic            [NumDomains-1:0]            sched_ep_abort;
logic            [NumDomains-1:0]            ep_sched_idle;
logic            [NumDomains-1:0]            dom_pwr_on;
logic            [NumDomains-1:0]            dom_repair_done;
logic                                        fuse_shadow_valid;
logic                                        key_on;
logic                                        abort_req;
sched_cfg_t                                  cfg;
logic                                        sw_start_p;
logic                                        sw_abort_p = 1'b0;
sched_state_t                                sched_state;
logic                                        prog_end_p;
prog_result_e                                prog_result;
logic                                        verdict_p;
logic            [   DomIdxW-1:0]            verdict_domain;
verdict_e                                    verdict;
group_status_t                               group_status;
logic                                        launch_skip_p;
logic                                        fail_valid_p;
fail_log_entry_t                             fail_entry;
logic            [ NumChains-1:0]            fail_chain;
logic                                        axi_error_p;
logic            [NumDomains-1:0]            repair_req_p;
logic            [NumDomains-1:0]            repair_pending;
logic                                        repair_p;
logic            [   DomIdxW-1:0]            repair_domain;
verdict_e                                    repair_verdict;
logic                                        mem_flags_p;
logic            [   DomIdxW-1:0]            mem_flags_domain;
logic            [NumMemories-1:0]           mem_flags;
logic            [NumDomains-1:0]            mem_flags_clear_p;
logic            [NumDomains-1:0]            power_return_p;
logic                                        fc_event_valid;
logic            [   DomIdxW-1:0]            fc_event_domain;
logic            [           2:0]            fc_event_verdict;

initial clk = 1'b0;
always #1.111ns clk = !clk;

jlb_sched #(
    .ScanEnOneCycle(ScanEnOneCycle)
) u_dut (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .por_n                       (rst_n),
    .axi_arvalid                 (axi_arvalid),
    .axi_arready                 (axi_arready),
    .axi_arid                    (axi_arid),
    .axi_araddr                  (axi_araddr),
    .axi_arlen                   (axi_arlen),
    .axi_arsize                  (axi_arsize),
    .axi_arburst                 (axi_arburst),
    .axi_arlock                  (axi_arlock),
    .axi_arcache                 (axi_arcache),
    .axi_arprot                  (axi_arprot),
    .axi_arqos                   (axi_arqos),
    .axi_rvalid                  (axi_rvalid),
    .axi_rready                  (axi_rready),
    .axi_rid                     ('0),
    .axi_rdata                   (axi_rdata),
    .axi_rresp                   (axi_rresp),
    .axi_rlast                   (axi_rlast),
    .chan_host_req_valid         (chan_host_req_valid),
    .chan_host_req_last          (chan_host_req_last),
    .chan_host_req_data          (chan_host_req_data),
    .host_chan_req_ready         (host_chan_req_ready),
    .host_chan_cpl_valid         (host_chan_cpl_valid),
    .host_chan_cpl               (host_chan_cpl),
    .host_sched_status_valid     (host_sched_status_valid),
    .host_sched_status           (host_sched_status),
    .host_sched_idle             (host_sched_idle),
    .group_host_req_valid        (group_host_req_valid),
    .group_host_req_last         (group_host_req_last),
    .group_host_req_data         (group_host_req_data),
    .host_group_req_ready        (host_group_req_ready),
    .host_group_cpl_valid        (host_group_cpl_valid),
    .host_group_cpl              (host_group_cpl),
    .host_sched_group_idle       (host_sched_group_idle),
    .sched_ep_abort              (sched_ep_abort),
    .ep_sched_idle               (ep_sched_idle),
    .dom_pwr_on                  (dom_pwr_on),
    .dom_repair_done             (dom_repair_done),
    .fuse_shadow_valid           (fuse_shadow_valid),
    .key_on                      (key_on),
    .key_off                     (1'b0),
    .abort_req                   (abort_req),
    .auth_sched_relock_p         (1'b0),
    .regs_sched_cfg              (cfg),
    .regs_sched_sw_start_p       (sw_start_p),
    .regs_sched_sw_abort_p       (sw_abort_p),
    .sched_regs_state            (sched_state),
    .sched_regs_start_refused_p  (),
    .sched_regs_overrun_p        (),
    .sched_regs_prog_end_p       (prog_end_p),
    .sched_regs_prog_result      (prog_result),
    .sched_regs_prog_alarm_p     (),
    .sched_regs_verdict_p        (verdict_p),
    .sched_regs_verdict_domain   (verdict_domain),
    .sched_regs_verdict          (verdict),
    .sched_regs_fail_valid_p     (fail_valid_p),
    .sched_regs_fail             (fail_entry),
    .sched_regs_chain            (fail_chain),
    .sched_regs_axi_error_p      (axi_error_p),
    .sched_regs_axi_stray_p      (),
    .regs_sched_repair_req_p     (repair_req_p),
    .sched_regs_repair_pending   (repair_pending),
    .sched_regs_repair_p         (repair_p),
    .sched_regs_repair_domain    (repair_domain),
    .sched_regs_repair_verdict   (repair_verdict),
    .sched_regs_mem_flags_p      (mem_flags_p),
    .sched_regs_mem_flags_domain (mem_flags_domain),
    .sched_regs_mem_flags        (mem_flags),
    .sched_regs_mem_flags_clear_p(mem_flags_clear_p),
    .sched_regs_power_return_p   (power_return_p),
    .sched_regs_group_status     (group_status),
    .sched_regs_launch_skip_p    (launch_skip_p),
    .fc_event_valid              (fc_event_valid),
    .fc_event_domain             (fc_event_domain),
    .fc_event_verdict            (fc_event_verdict)
);

// The idealized ring takes every request word at once
assign host_chan_req_ready = '1;

// ==========================================================================
// Errors and watchdog
// ==========================================================================

int unsigned cycle;
int unsigned errors;
string       first_error;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog expired");
  end
end

task automatic fail(input string reason);
  /*verilator no_inline_task*/
  if (errors == 0) first_error = reason;
  errors++;
  $display("[%0d] ERROR: %s", cycle, reason);
endtask

// ==========================================================================
// Reset and waits
// ==========================================================================

int unsigned release_cycle;

task automatic apply_reset();
  #1ps;
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  release_cycle = cycle;
endtask

// The register block gives its first CTRL pulse at the third edge after the
// release, which is the first edge of the scheduler out of its own reset
task automatic wait_register_ready();
  @(negedge clk);
  while (cycle < release_cycle + 2) @(negedge clk);
endtask

task automatic wait_cycles(input int n);
  /*verilator no_inline_task*/
  repeat (n) @(posedge clk);
endtask

// ==========================================================================
// Memory: 64-bit words, error responses on marked words
// ==========================================================================

// A burst starts no earlier than mem_latency cycles after its address
logic        [63:0] mem_words[logic [31:0]];
bit                 mem_error[logic [31:0]];
int unsigned        mem_latency = 0;

typedef struct {
  logic [31:0] addr;
  int          beats;
  int unsigned ready_at;
} burst_t;

burst_t             bursts    [$];

// Every burst in order, the reads of each word and the cycle in which the
// last beat of a burst at an address was taken
burst_t             reads_seen[$];
int unsigned        mem_reads [logic [31:0]];
int unsigned        burst_done_at[logic [31:0]];

function automatic logic [63:0] mem_read(input logic [31:0] addr);
  return mem_words.exists(addr) ? mem_words[addr] : 64'h0;
endfunction

assign axi_arready = 1'b1;

always @(posedge clk) begin
  if (rst_n && axi_arvalid && axi_arready) begin
    burst_t burst;
    burst.addr     = axi_araddr;
    burst.beats    = int'(axi_arlen) + 1;
    burst.ready_at = cycle + mem_latency;
    bursts.push_back(burst);
    reads_seen.push_back(burst);
    for (int b = 0; b < burst.beats; b++) begin
      logic [31:0] addr;
      addr = axi_araddr + 32'(8 * b);
      mem_reads[addr] = mem_reads.exists(addr) ? mem_reads[addr] + 1 : 1;
    end
  end
end

int unsigned beat_index;
int unsigned read_gap;

always @(posedge clk) begin
  if (!rst_n) begin
    axi_rvalid <= 1'b0;
    beat_index <= 0;
    read_gap   <= 0;
  end else if (axi_rvalid && axi_rready) begin
    axi_rvalid <= 1'b0;
    if (axi_rlast) begin
      burst_done_at[bursts[0].addr] = cycle;
      void'(bursts.pop_front());
      beat_index <= 0;
      read_gap   <= ReadGap;
    end else begin
      beat_index <= beat_index + 1;
    end
  end else if (read_gap != 0) begin
    read_gap <= read_gap - 1;
  end else if (bursts.size() != 0 && !axi_rvalid && cycle >= bursts[0].ready_at) begin
    logic [31:0] addr;
    addr = bursts[0].addr + 32'(8 * beat_index);
    axi_rvalid <= 1'b1;
    axi_rdata  <= mem_read(addr);
    axi_rresp  <= mem_error.exists(addr) ? 2'b10 : 2'b00;
    axi_rlast  <= (beat_index == bursts[0].beats - 1);
  end
end

// ==========================================================================
// Reports
// ==========================================================================

typedef struct {
  int       domain;
  verdict_e verdict;
} report_t;

report_t                events    [$];
prog_result_e           results   [$];
fail_log_entry_t        fail_log  [$];
logic   [NumChains-1:0] fail_chains[$];
int unsigned            fail_at   [$];
int unsigned            axi_errors;

// Each bench calls this from its own report process. A process of its own
// here would shift the random seeds of the bench processes declared after it.
task automatic take_reports();
  if (fc_event_valid) begin
    report_t report;
    report.domain  = int'(fc_event_domain);
    report.verdict = verdict_e'(fc_event_verdict);
    events.push_back(report);
    if (!verdict_p || verdict_domain != fc_event_domain || verdict != fc_event_verdict)
      fail("register verdict report differs from the fault collector event");
  end
  if (prog_end_p) results.push_back(prog_result);
  if (fail_valid_p) begin
    fail_log.push_back(fail_entry);
    fail_chains.push_back(fail_chain);
    fail_at.push_back(cycle);
  end
  if (axi_error_p) axi_errors++;
endtask

task automatic expect_event(input int index, input int d, input verdict_e expected,
                            input string what);
  /*verilator no_inline_task*/
  if (events.size() <= index) begin
    fail($sformatf("%s: %0d events", what, events.size()));
  end else if (events[index].domain != d || events[index].verdict != expected) begin
    fail($sformatf("%s: event %0d domain %0d verdict %0d, expected domain %0d verdict %0d",
                   what, index, events[index].domain, events[index].verdict, d, expected));
  end
endtask

task automatic finish_test();
  wait_cycles(20);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
  $finish;
endtask
