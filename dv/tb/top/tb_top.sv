// ============================================================================
// tb_top.sv
// Top-level testbench of jlb_top with plant and models
// ============================================================================

`timescale 1ns / 1ps

module tb_top #(
    // Reset values of the repair registers, set by the boot bench
    parameter logic [31:0] BootRepairBase = '0,
    parameter logic [ 3:0] BootRepairAuto = '0
);

  import jlb_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned NumDomains = 4;
  localparam int unsigned NumChains = 512;
  localparam int unsigned NumRandom = 32;
  localparam int unsigned MaxSessions = 1024;
  localparam int unsigned MaxFailLog = 1024;
  localparam int unsigned NumFields = 6;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegTrigEn = 12'h00C;
  localparam logic [11:0] RegBaseSw = 12'h010;
  localparam logic [11:0] RegBaseKeyOff = 12'h018;
  localparam logic [11:0] RegBudget = 12'h020;
  localparam logic [11:0] RegHsTimeout = 12'h028;
  localparam logic [11:0] RegStatusTimeout = 12'h02C;
  localparam logic [11:0] RegAttemptLimit = 12'h034;
  localparam logic [11:0] RegInject = 12'h038;
  localparam logic [11:0] RegVerdict0 = 12'h040;
  localparam logic [11:0] RegLinkErrors = 12'h054;
  localparam logic [11:0] RegAxiErrors = 12'h05C;
  localparam logic [11:0] RegFailLog0 = 12'h060;
  localparam logic [11:0] RegFailLog1 = 12'h064;
  localparam logic [11:0] RegFailLog2 = 12'h068;
  localparam logic [11:0] RegFailLog3 = 12'h06C;
  localparam logic [11:0] RegFailPop = 12'h070;
  localparam logic [11:0] RegIntStatus = 12'h080;
  localparam logic [11:0] RegIntEnable = 12'h084;
  localparam logic [11:0] RegIntClear = 12'h088;
  localparam logic [11:0] RegAlarmStatus = 12'h090;
  localparam logic [11:0] RegAuthStatus = 12'h0A8;

  localparam logic [31:0] IdValue = 32'h4A4C_5301;
  localparam logic [31:0] TrigEnSw = 32'h0000_0001;
  localparam logic [31:0] TrigEnKeyOff = 32'h0000_0004;
  localparam logic [31:0] CtrlSwStart = 32'h0000_0001;
  localparam int unsigned TriggerLsb = 4;
  localparam int unsigned TriggerSw = 0;
  localparam logic [31:0] IntProgEnd = 32'h0000_0001;
  localparam logic [31:0] StatusBusy = 32'h0000_0001;
  localparam logic [31:0] CtrlSwAbort = 32'h0000_0002;
  localparam int unsigned ProgResultLsb = 12;
  localparam int unsigned ProgPass = 1;
  localparam int unsigned ProgFail = 2;
  localparam logic [3:0] OpWrite = 4'h1;

  localparam int unsigned VerdictPass = 1;
  localparam int unsigned VerdictFail = 2;
  localparam int unsigned VerdictAbort = 3;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic   clk;
  logic   tck;
  logic   por_n;
  logic   rst_n;
  logic   trst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #10 tck = ~tck;
  end

  // Assertions wait for the first edge of each clock. In a two-state start, a
  // flop behind a reset made by a synchronizer is cleared by that edge rather
  // than by the reset level, because the derived reset can start low and never
  // fall.
  initial begin
    $assertoff(0);
    fork
      @(posedge clk);
      @(posedge tck);
    join
    #1ps;
    $asserton(0);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Device and models
  // ==========================================================================

  // A file list can build the device with domains whose scan enable needs
  // more than one cycle
  jlb_tb_device #(
`ifdef JLB_TB_SCAN_EN_ONE_CYCLE
      .ScanEnOneCycle (`JLB_TB_SCAN_EN_ONE_CYCLE),
`endif
      .RepairBaseReset(BootRepairBase),
      .RepairAutoReset(BootRepairAuto)
  ) u_device (.*);

  // ==========================================================================
  // Case data
  // ==========================================================================

  string              casedir;
  string              case_name;

  int unsigned        num_sessions;
  int unsigned        session_domain     [MaxSessions];
  int unsigned        session_verdict    [MaxSessions];
  int unsigned        session_detect     [MaxSessions];
  int unsigned        session_patterns   [MaxSessions];
  int unsigned        session_cycles     [MaxSessions];
  int unsigned        domain_sessions    [ NumDomains]  [$];
  bit                 expect_alarm;

  int unsigned        faillog_count;
  logic        [31:0] faillog_expected   [ MaxFailLog]  [6];

  logic        [31:0] program_base;
  int unsigned        budget;
  int unsigned        hs_timeout;
  int unsigned        status_timeout;
  bit                 rst_mid_enable;
  int unsigned        rst_mid_domain;
  int unsigned        rst_mid_pattern;
  bit                 inject_enable;
  int unsigned        inject_domain;
  int unsigned        inject_op;
  bit                 stall_check;
  int unsigned        agreement_percent;
  longint             watchdog_cycles;
  int unsigned        stall_limit;
  int unsigned        rst_mid_pending;
  int unsigned        inject_pattern;
  int unsigned        attempt_limit;
  logic        [31:0] expect_link_errors;
  bit                 abort_enable;
  int unsigned        abort_kind;
  int unsigned        abort_when;
  int unsigned        abort_domain;
  int unsigned        abort_count;
  int unsigned        abort_delay;
  bit                 glitch_enable;
  int unsigned        glitch_domain;
  int unsigned        glitch_pattern;
  int unsigned        glitch_cycles;
  bit                 flip_enable;
  int unsigned        flip_domain;
  int unsigned        flip_bit;
  int unsigned        link_limit;
  bit                 budget_check;
  int unsigned        domain_weight      [ NumDomains];
  bit                 race_enable;
  int unsigned        race_budget;
  int unsigned        auth_mode;
  bit                 xwindow_enable;
  int unsigned        xwindow_domain;
  int unsigned        xwindow_pattern;
  int unsigned        expect_result;
  bit                 sw_start;
  bit                 channel_check;
  bit                 polls_expected;
  int unsigned        table_seeds        [NumDomains]  [$];
  int unsigned        table_goldens      [NumDomains]  [$];

  int unsigned        fault_net_of       [int unsigned];
  int unsigned        fault_value_of     [int unsigned];
  string              fault_name_of      [int unsigned];
  bit                 transition_of      [int unsigned];
  int unsigned        init_file_of       [int unsigned];
  int unsigned        iso_delay_of       [int unsigned];

  int unsigned        errors;
  string              first_error;

  task automatic fail(input string reason);
    /*verilator no_inline_task*/
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= 20) $error("%s", reason);
  endtask

  task automatic read_settings();
    /*verilator no_inline_task*/
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [63:0] field [NumFields];
    string        path;

    program_base = '0;
    u_device.plant_kind = 0;
    u_device.plant_chain_len = 8;
    budget = 0;
    hs_timeout = 0;
    status_timeout = 0;
    rst_mid_enable = 1'b0;
    inject_enable = 1'b0;
    stall_check = 1'b0;
    agreement_percent = 0;
    watchdog_cycles = 400000;
    u_device.rst_stuck_mask = 0;
    stall_limit = 0;
    rst_mid_pending = 1;
    inject_pattern = 0;
    attempt_limit = 0;
    expect_link_errors = '0;
    abort_enable = 1'b0;
    glitch_enable = 1'b0;
    flip_enable = 1'b0;
    link_limit = 0;
    budget_check = 1'b0;
    race_enable = 1'b0;
    auth_mode = 0;
    xwindow_enable = 1'b0;
    sw_start = 1'b0;
    channel_check = 1'b0;
    polls_expected = 1'b0;
    for (int d = 0; d < NumDomains; d++) domain_weight[d] = 0;
    u_device.u_mem.latency_min = 0;
    u_device.u_mem.latency_max = 30;
    u_device.u_mem.arready_percent = 70;
    u_device.u_mem.rvalid_percent = 80;

    path = {casedir, "/", case_name, ".cfg"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %s\n",
          key,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          label
      );
      if (count < 8) break;
      case (key)
        "program_base":   program_base = field[0][31:0];
        "region":         u_device.u_mem.add_region(field[0][31:0], field[1][31:0], label);
        "plant": begin
          u_device.plant_kind = field[0];
          u_device.plant_chain_len = field[1];
        end
        "budget":         budget = field[0];
        "hs_timeout":     hs_timeout = field[0];
        "status_timeout": status_timeout = field[0];
        "latency": begin
          u_device.u_mem.latency_min = field[0];
          u_device.u_mem.latency_max = field[1];
        end
        "slverr": begin
          u_device.u_mem.slverr_enable = 1'b1;
          u_device.u_mem.slverr_low = field[0][31:0];
          u_device.u_mem.slverr_high = field[1][31:0];
        end
        "rst_mid": begin
          rst_mid_enable  = 1'b1;
          rst_mid_domain  = field[0];
          rst_mid_pattern = field[1];
          if (field[2] != 0) rst_mid_pending = field[2];
        end
        "inject": begin
          inject_enable  = 1'b1;
          inject_domain  = field[0];
          inject_op      = field[1];
          inject_pattern = field[2];
        end
        "attempt_limit":  attempt_limit = field[0];
        "link_errors":    expect_link_errors = field[0][31:0];
        "abort": begin
          abort_enable = 1'b1;
          abort_kind   = field[0];
          abort_when   = field[1];
          abort_domain = field[2];
          abort_count  = field[3];
          abort_delay  = field[4];
        end
        "pwr_glitch": begin
          glitch_enable  = 1'b1;
          glitch_domain  = field[0];
          glitch_pattern = field[1];
          glitch_cycles  = field[2];
        end
        "status_flip": begin
          flip_enable = 1'b1;
          flip_domain = field[0];
          flip_bit    = field[1];
        end
        "link_load":      link_limit = field[0];
        "budget_check":   budget_check = 1'b1;
        "budget_race": begin
          race_enable = 1'b1;
          race_budget = field[0];
        end
        "weight":         domain_weight[field[0]] = field[1];
        "auth":           auth_mode = field[0];
        "xwindow": begin
          xwindow_enable  = 1'b1;
          xwindow_domain  = field[0];
          xwindow_pattern = field[1];
        end
        "sw_start":       sw_start = 1'b1;
        "channel_check":  channel_check = 1'b1;
        "polls_expected": polls_expected = 1'b1;
        "tables": begin
          table_seeds[field[0]].push_back(field[1]);
          table_goldens[field[0]].push_back(field[2]);
        end
        "rst_stuck":      u_device.rst_stuck_mask |= 1 << field[0];
        "stall_check":    stall_check = 1'b1;
        "stall_limit":    stall_limit = field[0];
        "agreement":      agreement_percent = field[0];
        "watchdog":       watchdog_cycles = field[0];
        "fault": begin
          fault_net_of[field[0]*65536+field[1]]   = field[2];
          fault_value_of[field[0]*65536+field[1]] = field[3];
          fault_name_of[field[0]*65536+field[1]]  = label;
        end
        "tfault": begin
          fault_net_of[field[0]*65536+field[1]]   = field[2];
          fault_value_of[field[0]*65536+field[1]] = field[3];
          fault_name_of[field[0]*65536+field[1]]  = label;
          transition_of[field[0]*65536+field[1]]  = 1'b1;
        end
        "init":              init_file_of[field[0]*65536+field[1]] = field[2];
        "iso_delay_session": iso_delay_of[field[0]*65536+field[1]] = field[2];
        "trigger", "end", "unlock_table": ;
        default: begin
          if (!trig_setting(key, field) && !resets_setting(key, field) &&
              !repair_setting(key, field) && !group_err_setting(key, field) &&
              !los_setting(key, field) && !chain_setting(key, field) &&
              !quiet_setting(key, field) && !drop_setting(key, field))
            fail($sformatf("unknown setting %s", key));
        end
      endcase
    end
    $fclose(fd);
  endtask

  task automatic read_expected();
    /*verilator no_inline_task*/
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [63:0] field [NumFields];
    string        path;

    num_sessions = 0;
    faillog_count = 0;
    expect_alarm = 1'b0;
    expect_result = 0;
    path = {casedir, "/", case_name, ".exp"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %s\n",
          key,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          label
      );
      if (count < 8) break;
      case (key)
        "session": begin
          chain_note_session(field, label, 1'b1);
          session_domain[num_sessions]   = field[1];
          session_verdict[num_sessions]  = field[2];
          session_detect[num_sessions]   = field[3];
          session_patterns[num_sessions] = field[4];
          session_cycles[num_sessions]   = field[5];
          domain_sessions[field[1]].push_back(num_sessions);
          num_sessions++;
        end
        "faillog": begin
          chain_note_entry(field);
          for (int k = 0; k < 6; k++) faillog_expected[faillog_count][k] = field[k][31:0];
          faillog_count++;
        end
        "alarm": expect_alarm = field[0][0];
        "result": expect_result = field[0];
        "end": ;
        default:
        if (!chain_expectation(key, field, label)) fail($sformatf("unknown expectation %s", key));
      endcase
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Domains
  // ==========================================================================

  int unsigned                  session_index   [NumDomains];
  int unsigned                  clock_off_cycles[NumDomains];
  logic        [NumDomains-1:0] iso_req_q;

  // Plant state before a transition session
  bit                           init_pending    [NumDomains];
  int unsigned                  init_file       [NumDomains];
  int unsigned                  init_edges      [NumDomains];
  int unsigned                  init_count;
  int unsigned                  init_edges_min = '1;
  int unsigned                  init_edges_max;
  bit                           init_before_shift[NumDomains];

  // Random source of the X-prone chains. With an X window the source of
  // that domain reads zero except in the capture of one pattern, and never
  // reads zero there, so the unmasked chain is sure to disturb the signature.
  always @(posedge clk) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (xwindow_enable && d == xwindow_domain) begin
        if (gen_domain_patterns(d) == xwindow_pattern && u_device.dom_iso_req[d])
          u_device.random_in[d] <= NumRandom'($urandom) | NumRandom'(32'h0101_0101);
        else u_device.random_in[d] <= '0;
      end else if (chain_x_drives(d)) begin
        u_device.random_in[d] <= chain_x_value(d);
      end else begin
        u_device.random_in[d] <= NumRandom'($urandom);
      end
    end
  end

  // ==========================================================================
  // Session tracking: fault, pattern time and count per session
  // ==========================================================================

  task automatic begin_session(input int unsigned d);
    /*verilator no_inline_task*/
    int unsigned index;
    int unsigned key;
    int unsigned count;

    index = session_index[d];
    session_index[d]++;
    key   = d * 65536 + index;
    count = domain_sessions[d].size();
    if (fault_net_of.exists(key)) begin
      u_device.fault_enable[d] = 1'b1;
      u_device.fault_net[d] = fault_net_of[key];
      u_device.fault_value[d] = fault_value_of[key][0];
    end else begin
      u_device.fault_enable[d] = 1'b0;
    end
    u_device.fault_transition[d] = transition_of.exists(key);
    if (transition_of.exists(key) && !init_file_of.exists(key))
      fail($sformatf("domain %0d session %0d: transition fault without a plant state", d, index));
    init_pending[d] = init_file_of.exists(key);
    if (init_pending[d]) init_file[d] = init_file_of[key];
    if (iso_delay_of.exists(key)) u_device.iso_delay[d] = iso_delay_of[key];
    chain_begin_session(d, index);
    if (count > 0) begin
      u_device.monitor_cycles[d]   = session_cycles[domain_sessions[d][index%count]];
      u_device.monitor_patterns[d] = session_patterns[domain_sessions[d][index%count]];
    end
    u_device.monitor_length[d] = los_session_length(key);
    u_device.monitor_launch_shift[d] = u_device.monitor_length[d] != 0;
  endtask

  always @(posedge clk) begin
    iso_req_q <= u_device.dom_iso_req;
    for (int d = 0; d < NumDomains; d++) begin
      if (u_device.dom_iso_req[d] && !iso_req_q[d]) begin_session(d);
      if (!u_device.dom_iso_req[d] && iso_req_q[d] && init_pending[d])
        fail($sformatf("domain %0d: session ended before its plant state was set", d));
      if (por_n && !u_device.dom_clk_en[d]) clock_off_cycles[d]++;
    end
  end

  // ==========================================================================
  // Plant state before a session
  // ==========================================================================

  // The plant clocks in function through isolation and the wait for GO, so
  // the case's state is set in the first cycle with the clock enable low.
  // Edges counted before it show how far the isolation delays moved it.
  always @(negedge clk) begin
    for (int d = 0; d < NumDomains; d++) begin
      if (init_before_shift[d] && u_device.dom_clk_en[d]) begin
        if (!u_device.dom_scan_en[d])
          fail($sformatf("domain %0d: capture edge between the plant state and the first shift",
                         d));
        init_before_shift[d] = 1'b0;
      end
      if (init_pending[d] && u_device.dom_iso_req[d]) begin
        if (u_device.dom_clk_en[d]) begin
          init_edges[d]++;
        end else begin
          u_device.set_plant_state(d, $sformatf("%s/%s_init%0d.hex", casedir, case_name,
                                                init_file[d]));
          init_pending[d] = 1'b0;
          init_before_shift[d] = 1'b1;
          init_count++;
          if (init_edges[d] < init_edges_min) init_edges_min = init_edges[d];
          if (init_edges[d] > init_edges_max) init_edges_max = init_edges[d];
          init_edges[d] = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Ring link probes
  // ==========================================================================

  // Link 0 runs from the host to node 0, link k + 1 from node k onwards, and
  // link 4 is the return to the host.
  localparam int unsigned NumLinks = NumDomains + 1;

  ring_flit_t  link_flit         [  NumLinks];
  longint      link_words        [  NumLinks];
  longint      link_cycles;
  longint      start_headers     [NumDomains];
  longint      id_reads;
  bit          flip_done;
  bit          flip_forced;
  bit          status_packet;
  int unsigned status_word_index;
  int unsigned flip_count;
  longint      seed_writes       [        32];
  longint      other_writes;
  longint      host_reads;
  longint      host_syncs;
  ring_flit_t  flip_value;
  longint      polls_after_flip;

  assign link_flit[0] = u_device.u_dut.u_host.host_ring_flit;
  assign link_flit[1] = u_device.u_dut.g_domain[0].u_domain.u_node.ring_out_flit;
  assign link_flit[2] = u_device.u_dut.g_domain[1].u_domain.u_node.ring_out_flit;
  assign link_flit[3] = u_device.u_dut.g_domain[2].u_domain.u_node.ring_out_flit;
  assign link_flit[4] = u_device.u_dut.g_domain[3].u_domain.u_node.ring_out_flit;

  // Steady state of a load run: every domain past its second pattern and
  // none within two patterns of its end
  function automatic bit load_window();
    for (int d = 0; d < NumDomains; d++) begin
      if (domain_sessions[d].size() == 0) return 1'b0;
      if (gen_domain_patterns(d) < 2) return 1'b0;
      if (gen_domain_patterns(d) + 2 > session_patterns[domain_sessions[d][0]]) return 1'b0;
      if (!u_device.dom_iso_req[d]) return 1'b0;
      if (!chain_load_session(d)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Request headers on the host link
  always @(posedge clk) begin
    pkt_hdr_t header;

    header = pkt_hdr_t'(link_flit[0].data);
    if (por_n && link_flit[0].valid && link_flit[0].sop) begin
      if (header.op == OP_WRITE && header.addr == EpCtrl && header.dst < NumDomains)
        start_headers[header.dst]++;
      if (header.op == OP_READ && header.addr == EpId) id_reads++;
      if (flip_done && header.op == OP_READ && header.addr == EpStatus && header.dst == flip_domain)
        polls_after_flip++;
    end
    if (link_limit != 0 && load_window()) begin
      link_cycles++;
      for (int k = 0; k < NumLinks; k++) if (link_flit[k].valid) link_words[k]++;
      if (link_flit[0].valid && link_flit[0].sop) begin
        if (header.op == OP_WRITE && header.addr == EpSeedLo) seed_writes[header.len]++;
        else if (header.op == OP_WRITE) other_writes++;
        else if (header.op == OP_READ) host_reads++;
        else host_syncs++;
      end
    end
  end

  // Fault injector on the return link. The payload of every STATUS from the
  // domain that shows ENDED under a session tag gets one bit inverted in front
  // of the host, so the CRC check drops each of them and only a poll can
  // deliver the verdict.
  always @(negedge clk) begin
    ring_flit_t   flit;
    pkt_hdr_t     header;
    status_word_t word;

    // The node behind the forced port must have moved on to the trailer
    if (flip_forced) begin
      if (link_flit[4] == flip_value) fail("status_flip: the force reached the node 3 register");
      release u_device.u_dut.u_host.ring_host_flit;
      flip_forced = 1'b0;
    end
    flit = u_device.u_dut.u_host.ring_host_flit;
    if (flip_enable && por_n && flit.valid) begin
      if (flit.sop) begin
        header = pkt_hdr_t'(flit.data);
        status_packet = header.op == OP_STATUS && header.src == flip_domain;
        status_word_index = 0;
      end else begin
        status_word_index++;
        word = status_word_t'(flit.data);
        if (status_packet && status_word_index == 1 && word.state == SESS_ENDED &&
            word.tag != '0) begin
          flit.data[flip_bit] = ~flit.data[flip_bit];
          force u_device.u_dut.u_host.ring_host_flit = flit;
          flip_value  = flit;
          flip_forced = 1'b1;
          flip_done   = 1'b1;
          flip_count++;
          $display(
              "status_flip: domain %0d ENDED tag %0d verdict %0d, bit %0d inverted at cycle %0d",
              flip_domain, word.tag, word.verdict, flip_bit, cycle);
        end
      end
    end
  end

  // ==========================================================================
  // Request channel probes
  // ==========================================================================

  // Requests of each domain channel are matched with their completions,
  // which come back in request order. The checks follow the session context
  // rules: a full preload before START, one status poll outstanding at a
  // time, and no fail drain READ for a domain that never fails.
  typedef struct {
    logic [3:0]  op;
    logic [10:0] addr;
  } chan_request_t;

  chan_request_t chan_pending      [NumDomains] [$];
  bit            chan_in_packet    [NumDomains];
  int unsigned   chan_seed_pushes  [NumDomains];
  int unsigned   chan_golden_pushes[NumDomains];
  int unsigned   chan_starts       [NumDomains];
  int unsigned   chan_polls        [NumDomains];
  int unsigned   chan_fail_reads   [NumDomains];

  function automatic int unsigned polls_pending(input int unsigned d);
    int unsigned count;

    count = 0;
    for (int k = 0; k < chan_pending[d].size(); k++) begin
      if (chan_pending[d][k].op == OP_READ && chan_pending[d][k].addr == EpStatus) count++;
    end
    return count;
  endfunction

  function automatic bit write_covers(input chan_cmd_t command, input logic [10:0] address);
    return command.op == OP_WRITE && address >= command.addr &&
           32'(address) < 32'(command.addr) + 32'(command.len);
  endfunction

  // Preload of one session at its START against the sizes of its tables
  task automatic check_preload(input int unsigned d);
    /*verilator no_inline_task*/
    int unsigned index;
    int unsigned seeds;
    int unsigned goldens;

    index = chan_starts[d];
    if (index >= table_seeds[d].size()) return;
    seeds   = table_seeds[d][index] < 2 ? table_seeds[d][index] : 2;
    goldens = table_goldens[d][index] < 2 ? table_goldens[d][index] : 2;
    if (chan_seed_pushes[d] < seeds || chan_golden_pushes[d] < goldens)
      fail($sformatf(
           "domain %0d session %0d: START after %0d seed and %0d golden pushes, preload %0d and %0d",
           d,
           index,
           chan_seed_pushes[d],
           chan_golden_pushes[d],
           seeds,
           goldens
           ));
  endtask

  always @(posedge clk) begin
    chan_cmd_t command;

    if (!u_device.u_dut.ctrl_rst_n) begin
      for (int d = 0; d < NumDomains; d++) begin
        chan_pending[d].delete();
        chan_in_packet[d] = 1'b0;
      end
    end else if (channel_check) begin
      for (int d = 0; d < NumDomains; d++) begin
        if (u_device.u_dut.u_host.host_chan_cpl_valid[d]) begin
          if (chan_pending[d].size() == 0)
            fail($sformatf("domain %0d: completion with no request", d));
          else void'(chan_pending[d].pop_front());
        end
        command = chan_cmd_t'(u_device.u_dut.u_host.chan_host_req_data[d]);

        // A poll offered to the host counts as sent, even while the host
        // holds it back
        if (u_device.u_dut.u_host.chan_host_req_valid[d] && !chan_in_packet[d] &&
            command.op == OP_READ && command.addr == EpStatus && polls_pending(d) != 0)
          fail($sformatf("domain %0d: status poll sent with another one outstanding", d));

        if (u_device.u_dut.u_host.chan_host_req_valid[d] &&
            u_device.u_dut.u_host.host_chan_req_ready[d]) begin
          if (!chan_in_packet[d]) begin
            if (command.op == OP_READ && command.addr == EpStatus) chan_polls[d]++;
            if (command.op == OP_READ && command.addr == EpFailHead) chan_fail_reads[d]++;
            if (write_covers(command, EpCtrl)) begin
              check_preload(d);
              chan_starts[d]++;
              chan_seed_pushes[d]   = 0;
              chan_golden_pushes[d] = 0;
            end
            if (write_covers(command, EpSeedPush)) chan_seed_pushes[d]++;
            if (write_covers(command, EpGoldenPush)) chan_golden_pushes[d]++;
            chan_pending[d].push_back('{op: command.op, addr: command.addr});
          end
          chan_in_packet[d] = !u_device.u_dut.u_host.chan_host_req_last[d];
        end
      end
    end
  end

  task automatic check_channels();
    /*verilator no_inline_task*/
    bit fails;

    if (!channel_check) return;
    for (int d = 0; d < NumDomains; d++) begin
      fails = 1'b0;
      for (int i = 0; i < domain_sessions[d].size(); i++) begin
        if (session_verdict[domain_sessions[d][i]] != VerdictPass) fails = 1'b1;
      end
      $display("MEASURE domain=%0d starts=%0d status_polls=%0d fail_reads=%0d", d, chan_starts[d],
               chan_polls[d], chan_fail_reads[d]);
      if (!fails && chan_fail_reads[d] != 0)
        fail($sformatf("domain %0d: %0d fail drain READs, no session fails", d, chan_fail_reads[d]
             ));
      if (polls_expected && domain_sessions[d].size() != 0 && chan_polls[d] == 0)
        fail($sformatf("domain %0d: no status poll", d));
      if (chan_starts[d] != domain_sessions[d].size())
        fail($sformatf("domain %0d: %0d STARTs for %0d sessions", d, chan_starts[d],
                       domain_sessions[d].size()));
    end
  endtask

  task automatic report_links();
    /*verilator no_inline_task*/
    if (link_limit == 0) return;
    for (int k = 0; k < NumLinks; k++) begin
      real load;

      load = link_cycles == 0 ? 0.0 : 100.0 * real'(link_words[k]) / real'(link_cycles);
      $display("MEASURE link=%0d words=%0d cycles=%0d load=%0.1f%% limit=%0d%%", k, link_words[k],
               link_cycles, load, link_limit);
      if (link_cycles < 200) fail($sformatf("load window of %0d cycles only", link_cycles));
      if (link_words[k] * 100 >= longint'(link_limit) * link_cycles)
        fail($sformatf("link %0d load %0.1f%%, budget %0d%%", k, load, link_limit));
    end
    $display("MEASURE host_link_packets seed_writes_len3=%0d len5=%0d other_writes=%0d %s",
             seed_writes[3], seed_writes[5], other_writes, $sformatf("reads=%0d syncs=%0d",
                                                                     host_reads, host_syncs));
  endtask

  task automatic check_flip();
    /*verilator no_inline_task*/
    if (!flip_enable) return;
    if (!flip_done) fail("status_flip: no ENDED status seen on the return link");
    if (polls_after_flip == 0) fail("status_flip: no status poll after the lost STATUS");
    $display("MEASURE status_flips=%0d status_polls_after_flip=%0d", flip_count, polls_after_flip);
  endtask

  // ==========================================================================
  // Power budget
  // ==========================================================================

  int unsigned budget_peak;
  int unsigned budget_concurrency;

  // An isolated domain always holds the weight of its session, so the sum
  // over isolated domains bounds the admitted weight from below.
  always @(posedge clk) begin
    int unsigned held;
    int unsigned active;

    if (budget_check && por_n && rst_n) begin
      held   = 0;
      active = 0;
      for (int d = 0; d < NumDomains; d++) begin
        if (u_device.dom_iso_req[d]) begin
          held += domain_weight[d];
          active++;
        end
      end
      if (held > budget_peak) budget_peak = held;
      if (active > budget_concurrency) budget_concurrency = active;
      if (held > budget)
        fail($sformatf("isolated domains hold weight %0d, budget %0d", held, budget));
    end
  end

  task automatic check_budget();
    /*verilator no_inline_task*/
    if (!budget_check) return;
    $display("MEASURE budget=%0d peak_isolated_weight=%0d peak_isolated_domains=%0d", budget,
             budget_peak, budget_concurrency);
    if (budget_concurrency < 2) fail("budget: never two sessions at once");
  endtask

  // ==========================================================================
  // BUDGET written in the admission decision cycle
  // ==========================================================================

  // After the first admission, the write lowers BUDGET below the held weight
  // plus the weight of the next admission. Its setup phase is the cycle in
  // which the next descriptor's last beat reaches the queue, so its access
  // phase is the first cycle in which that descriptor can be admitted. The
  // monitor confirms that the new value first showed in a start-pulse cycle,
  // that is one cycle after the decision. Sampling is on the falling edge.
  logic [31:0] race_budget_seen;
  bit          race_hit;
  longint      race_cycle;

  function automatic bit desc_last_beat();
    return u_device.u_dut.u_sched.fetch_req_beat_valid_q && u_device.u_dut.u_sched.fetch_req_beat_q.last &&
        (int'(u_device.u_dut.u_sched.fetch_req_beat_q.requester) == jlb_sched_pkg::DescRequester);
  endfunction

  always @(negedge clk) begin
    logic [31:0] current;

    current = 32'(u_device.u_dut.u_sched.regs_sched_cfg.budget);
    if (race_enable && por_n && rst_n && !race_hit && (u_device.u_dut.u_sched.admit_ctx_start_p != '0) &&
        (current == race_budget) && (race_budget_seen != race_budget)) begin
      race_hit   = 1'b1;
      race_cycle = cycle;
    end
    race_budget_seen = current;
  end

  task automatic run_budget_race();
    /*verilator no_inline_task*/
    do @(negedge clk); while (u_device.u_dut.u_sched.admit_ctx_start_p == '0);
    do @(negedge clk); while (!desc_last_beat());
    u_device.u_apb.write(RegBudget, race_budget);
    repeat (8) @(negedge clk);
    u_device.u_apb.write(RegBudget, budget);
  endtask

  task automatic check_budget_race();
    /*verilator no_inline_task*/
    if (!race_enable) return;
    if (race_hit) $display("MEASURE budget_race_cycle=%0d budget=%0d", race_cycle, race_budget);
    else fail("BUDGET write did not land in an admission decision cycle");
  endtask

  // ==========================================================================
  // Aborts and power loss
  // ==========================================================================

  int unsigned resets_before[NumDomains];

  task automatic issue_abort();
    /*verilator no_inline_task*/
    if (abort_kind == 1) begin
      u_device.u_apb.write(RegCtrl, CtrlSwAbort);
    end else begin
      u_device.abort_req <= 1'b1;
      repeat (200) @(posedge clk);
      u_device.abort_req <= 1'b0;
    end
  endtask

  task automatic run_abort();
    /*verilator no_inline_task*/
    int unsigned d;

    d = abort_domain;
    if (abort_when == 0) begin
      wait (start_headers[d] == abort_count);
      $display("abort: START %0d to domain %0d on the ring at cycle %0d", abort_count, d, cycle);
      repeat (abort_delay) @(posedge clk);
    end else begin
      while (gen_domain_patterns(d) < abort_count) @(posedge clk);
      wait (u_device.dom_scan_en[d] && u_device.dom_clk_en[d]);
      repeat (u_device.plant_chain_len / 2) @(posedge clk);
      if (!u_device.dom_scan_en[d]) fail("abort: domain not shifting when the abort was given");
      $display("abort: mid-shift of pattern %0d on domain %0d at cycle %0d", gen_domain_patterns(d
               ), d, cycle);
    end
    issue_abort();
  endtask

  task automatic run_glitch();
    /*verilator no_inline_task*/
    int unsigned d;

    d = glitch_domain;
    while (gen_domain_patterns(d) < glitch_pattern) @(posedge clk);
    wait (u_device.dom_scan_en[d] && u_device.dom_clk_en[d]);
    repeat (u_device.plant_chain_len / 2) @(posedge clk);
    resets_before[d] = u_device.responder_resets[d];
    $display("pwr_glitch: domain %0d power off at cycle %0d, pattern %0d", d, cycle,
             gen_domain_patterns(d));
    @(negedge clk);
    u_device.dom_pwr_on[d] = 1'b0;
    for (int k = 0; k < glitch_cycles; k++) begin
      @(posedge clk);
      if (!u_device.dom_iso_req[d]) fail("pwr_glitch: iso_req fell while the domain was off");
      if (k > 8 && (!u_device.dom_clk_en[d] || u_device.dom_scan_en[d]))
        fail("pwr_glitch: clock enable low or scan enable high while the domain was off");
    end
    @(negedge clk);
    u_device.dom_pwr_on[d] = 1'b1;
    wait (!u_device.dom_iso_req[d]);
    if (u_device.responder_resets[d] == resets_before[d])
      fail("pwr_glitch: isolation released with no domain reset after the power returned");
    $display("pwr_glitch: domain %0d released at cycle %0d after %0d reset(s)", d, cycle,
             u_device.responder_resets[d] - resets_before[d]);
  endtask

  // ==========================================================================
  // External access over JTAG
  // ==========================================================================

  localparam logic [3:0] IrIdcode = 4'h1;
  localparam logic [3:0] IrChallenge = 4'h8;
  localparam logic [3:0] IrResponse = 4'h9;
  localparam logic [3:0] IrUnlockStatus = 4'hA;
  localparam logic [3:0] IrRingAccess = 4'hB;
  localparam logic [31:0] IdCode = 32'h14A4_C001;
  localparam int unsigned ChallengeLength = 65;
  localparam int unsigned ResponseLength = 64;
  localparam int unsigned UnlockStatusLength = 8;
  localparam int unsigned RingAccessLength = 51;
  localparam int unsigned UnlockedBit = 0;
  localparam int unsigned LockoutBit = 1;
  localparam int unsigned BusyBit = 4;
  localparam int unsigned ValidBit = 7;
  localparam int unsigned RingRefusedBit = 49;
  localparam int unsigned RingLinkErrorBit = 48;
  localparam int unsigned RingDoneBit = 50;

  // The key must never show on a port. Every APB read, every captured data
  // register and the read address bus are compared with each 32-bit slice
  // of the key.
  int unsigned key_leaks;

  function automatic bit holds_key_slice(input logic [79:0] value);
    for (int k = 0; k + 32 <= 80; k += 4) begin
      for (int v = 0; v + 32 <= 80; v++) begin
        if (value[v+:32] == u_device.otp_key[k+:32]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (auth_mode != 0 && por_n) begin
      if (u_device.apb_psel && u_device.apb_penable && u_device.apb_pready &&
          !u_device.apb_pwrite && holds_key_slice(80'(u_device.apb_prdata)))
        key_leaks++;
      if (u_device.axi_arvalid && holds_key_slice(80'(u_device.axi_araddr))) key_leaks++;
    end
  end

  task automatic scan_dr(input logic [3:0] code, input int unsigned length,
                         input logic [79:0] data_in, output logic [79:0] data_out);
    /*verilator no_inline_task*/
    u_device.u_jtag.load_ir(code);
    u_device.u_jtag.shift_dr(length, data_in, data_out);
    if (holds_key_slice(data_out)) key_leaks++;
  endtask

  task automatic unlock_status(output logic [7:0] status);
    /*verilator no_inline_task*/
    logic [79:0] captured;

    u_device.u_jtag.load_ir(IrUnlockStatus);
    for (int k = 0; k < 40; k++) begin
      u_device.u_jtag.idle(20);
      u_device.u_jtag.shift_dr(UnlockStatusLength, '0, captured);
      if (captured[ValidBit] && !captured[BusyBit]) break;
    end
    status = captured[7:0];
    if (!status[ValidBit] || status[BusyBit])
      fail($sformatf("auth: UNLOCK_STATUS 0x%02h never valid and idle", status));
  endtask

  // One attempt: a fresh challenge, then the model's PRESENT-80 encryption
  // of it, inverted in bit 0 for a wrong response
  task automatic unlock_attempt(input bit correct, input bit expect_challenge,
                                output logic [7:0] status);
    /*verilator no_inline_task*/
    logic [79:0] captured;
    logic [63:0] challenge;
    logic [63:0] response;
    bit          ready;

    ready = 1'b0;
    u_device.u_jtag.load_ir(IrChallenge);
    for (int k = 0; k < 20 && !ready; k++) begin
      u_device.u_jtag.idle(10);
      u_device.u_jtag.shift_dr(ChallengeLength, '0, captured);
      ready = captured[64];
    end
    challenge = captured[63:0];
    if ($isunknown(challenge)) fail("auth: challenge with unknown bits");
    if (expect_challenge) begin
      if (!ready) fail("auth: challenge never ready");
      else if (!(challenge inside {u_device.trng_taken}))
        fail($sformatf("auth: challenge 0x%016h is no word taken from the TRNG", challenge));
    end
    model_response(challenge, 0, response);
    response ^= 64'(!correct);
    scan_dr(IrResponse, ResponseLength, 80'(response), captured);
    unlock_status(status);
    $display("auth: %s response at cycle %0d, UNLOCK_STATUS 0x%02h", correct ? "right" : "wrong",
             cycle, status);
  endtask

  task automatic ring_access(input bit write, input int unsigned dst, input logic [10:0] address,
                             input logic [31:0] data, output logic [50:0] result);
    /*verilator no_inline_task*/
    logic [79:0] request;
    logic [79:0] captured;

    request = '0;
    request[31:0] = data;
    request[42:32] = address;
    request[43] = write;
    request[47:44] = 4'(dst);
    request[48] = 1'b1;
    scan_dr(IrRingAccess, RingAccessLength, request, captured);
    for (int k = 0; k < 40; k++) begin
      u_device.u_jtag.idle(20);
      u_device.u_jtag.shift_dr(RingAccessLength, '0, captured);
      if (captured[RingDoneBit]) break;
    end
    result = captured[50:0];
    if (!result[RingDoneBit]) fail("auth: ring access never done");
  endtask

  task automatic check_auth_register(input bit unlocked, input bit lockout,
                                     input int unsigned failures, input string step);
    /*verilator no_inline_task*/
    logic [31:0] data;

    u_device.u_apb.read(RegAuthStatus, data);
    if (data[0] != unlocked || data[1] != lockout || data[3:2] != failures)
      fail($sformatf(
           "auth %s: AUTH_STATUS 0x%08h, expected unlocked %0b lockout %0b count %0d",
           step,
           data,
           unlocked,
           lockout,
           failures
           ));
  endtask

  task automatic expect_status(input logic [7:0] status, input bit unlocked, input bit lockout,
                               input int unsigned failures, input string step);
    /*verilator no_inline_task*/
    if (status[UnlockedBit] != unlocked || status[LockoutBit] != lockout || status[3:2] != failures)
      fail($sformatf(
           "auth %s: UNLOCK_STATUS 0x%02h, expected unlocked %0b lockout %0b count %0d",
           step,
           status,
           unlocked,
           lockout,
           failures
           ));
  endtask

  task automatic auth_start();
    /*verilator no_inline_task*/
    logic [79:0] captured;
    logic [ 7:0] status;

    u_device.u_jtag.reset_tap();
    scan_dr(IrIdcode, 32, '0, captured);
    if (captured[31:0] != IdCode) fail($sformatf("auth: IDCODE 0x%08h", captured[31:0]));
    unlock_status(status);
    expect_status(status, 1'b0, 1'b0, 0, "after reset");
  endtask

  // Unlock while the program runs: the attempt is processed and a ring
  // request is refused until the program has ended
  task automatic auth_during_program();
    /*verilator no_inline_task*/
    logic   [ 7:0] status;
    logic   [50:0] result;
    logic   [31:0] data;
    longint        reads_before;

    wait (u_device.dom_iso_req[0]);
    unlock_attempt(1'b1, 1'b1, status);
    expect_status(status, 1'b1, 1'b0, 0, "unlock during the program");
    reads_before = id_reads;
    ring_access(1'b0, 1, EpId, '0, result);
    if (!result[RingRefusedBit]) fail("auth: ring access during the program not refused");
    if (id_reads != reads_before) fail("auth: refused ring access reached the ring");
    u_device.u_apb.read(RegStatus, data);
    if (!(data & StatusBusy)) fail("auth: program ended before the refused ring access");
  endtask

  // After the program: ring access, three failures, lockout through rst_n,
  // and release by por_n
  task automatic auth_after_program();
    /*verilator no_inline_task*/
    logic [ 7:0] status;
    logic [50:0] result;

    ring_access(1'b0, 1, EpId, '0, result);
    if (result[RingRefusedBit] || result[RingLinkErrorBit] || result[47:32] != 0 ||
        result[31:0] != 32'h4A4C_0001)
      fail($sformatf("auth: EP_ID read after the program gives 0x%013h", result));
    check_auth_register(1'b1, 1'b0, 0, "unlocked");

    for (int n = 1; n <= 3; n++) begin
      unlock_attempt(1'b0, 1'b1, status);
      expect_status(status, 1'b0, n == 3, n, $sformatf("wrong response %0d", n));
      if (n == 1) begin
        ring_access(1'b0, 1, EpId, '0, result);
        if (!result[RingRefusedBit]) fail("auth: ring access open after a wrong response");
      end
    end
    unlock_attempt(1'b1, 1'b0, status);
    expect_status(status, 1'b0, 1'b1, 3, "right response in lockout");

    @(negedge clk);
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    check_auth_register(1'b0, 1'b1, 3, "after rst_n");
    unlock_attempt(1'b1, 1'b0, status);
    expect_status(status, 1'b0, 1'b1, 3, "right response after rst_n");

    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    @(negedge clk);
    por_n = 1'b1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    check_auth_register(1'b0, 1'b0, 0, "after por_n");
    u_device.u_jtag.reset_tap();
    unlock_attempt(1'b1, 1'b1, status);
    expect_status(status, 1'b1, 1'b0, 0, "right response after por_n");
    check_auth_register(1'b1, 1'b0, 0, "unlocked after por_n");

    if (u_device.u_jtag.tdo_en_errors != 0)
      fail($sformatf("auth: jtag_tdo_en low in %0d shift cycles", u_device.u_jtag.tdo_en_errors));
    if (key_leaks != 0) fail($sformatf("auth: key slice seen %0d times on a port", key_leaks));
    $display("MEASURE jtag_scans=%0d", u_device.u_jtag.scans);
  endtask

  // A session of the tester on endpoint 0 with no seeds, so it stays active
  // until the scheduler aborts it at the program start
  localparam logic [7:0] TesterTag = 8'h5A;

  task automatic tester_session();
    /*verilator no_inline_task*/
    logic [ 7:0] status;
    logic [50:0] result;

    unlock_attempt(1'b1, 1'b1, status);
    expect_status(status, 1'b1, 1'b0, 0, "unlock before the tester session");
    ring_access(1'b1, 0, EpCfg0, 32'h0100_0700, result);
    if (result[49:32] != 0) fail($sformatf("tester: EP_CFG0 write gives 0x%013h", result));
    ring_access(1'b1, 0, EpCfg1, 32'h0001_0004, result);
    if (result[49:32] != 0) fail($sformatf("tester: EP_CFG1 write gives 0x%013h", result));
    ring_access(1'b1, 0, EpCfg2, 32'h0000_0010, result);
    if (result[49:32] != 0) fail($sformatf("tester: EP_CFG2 write gives 0x%013h", result));
    ring_access(1'b1, 0, EpCtrl, {16'h0, TesterTag, 8'h01}, result);
    if (result[49:32] != 0) fail($sformatf("tester: START gives 0x%013h", result));
    ring_access(1'b0, 0, EpStatus, '0, result);
    if (result[31:24] != TesterTag || result[23:21] == SESS_IDLE || result[23:21] == SESS_ENDED)
      fail($sformatf("tester: EP_STATUS 0x%08h after START", result[31:0]));
    $display("tester: session with tag 0x%02h active at cycle %0d, EP_STATUS 0x%08h", TesterTag,
             cycle, result[31:0]);
  endtask

  // ==========================================================================
  // Reset checks
  // ==========================================================================

  // No port takes a transfer while the controller is in reset
  always @(posedge clk) begin
    if (por_n && !rst_n) begin
      if (u_device.apb_psel && u_device.apb_pready) fail("PREADY high during rst_n");
      if (u_device.fc_event_valid) fail("fault collector event during rst_n");
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================

  task automatic program_registers();
    /*verilator no_inline_task*/
    logic [31:0] data;

    u_device.u_apb.read(RegId, data);
    if (data !== IdValue) fail($sformatf("ID reads 0x%08h", data));
    u_device.u_apb.write(RegIntEnable, IntProgEnd);
    if (budget != 0) u_device.u_apb.write(RegBudget, budget);
    if (attempt_limit != 0) u_device.u_apb.write(RegAttemptLimit, attempt_limit);
    if (hs_timeout != 0) u_device.u_apb.write(RegHsTimeout, hs_timeout);
    if (status_timeout != 0) u_device.u_apb.write(RegStatusTimeout, status_timeout);
    if (sw_start) begin
      u_device.u_apb.write(RegBaseSw, program_base);
      u_device.u_apb.write(RegTrigEn, TrigEnSw);
    end else begin
      u_device.u_apb.write(RegBaseKeyOff, program_base);
      u_device.u_apb.write(RegTrigEn, TrigEnKeyOff);
    end
  endtask

  task automatic start_program();
    /*verilator no_inline_task*/
    if (sw_start) u_device.u_apb.write(RegCtrl, CtrlSwStart);
    else pulse_key_off();
  endtask

  task automatic pulse_key_off();
    /*verilator no_inline_task*/
    @(posedge clk);
    u_device.key_off <= 1'b1;
    repeat (8) @(posedge clk);
    u_device.key_off <= 1'b0;
  endtask

  task automatic wait_program_end(input longint limit);
    /*verilator no_inline_task*/
    logic   [31:0] status;
    logic   [31:0] int_status;
    longint        start;
    bit            seen_busy;

    start = cycle;
    seen_busy = 1'b0;
    forever begin
      repeat (64) @(posedge clk);
      u_device.u_apb.read(RegStatus, status);
      // A program that fails on its first read can end between two polls
      u_device.u_apb.read(RegIntStatus, int_status);
      if ((status & StatusBusy) || (int_status & IntProgEnd)) seen_busy = 1'b1;
      if (seen_busy && !(status & StatusBusy)) break;
      if (!seen_busy && cycle - start > 5000) begin
        fail("no program started after the trigger");
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "program still busy after %0d cycles (STATUS 0x%08h, %0d events)",
             limit,
             status,
             u_device.u_fc.events.size()
             ));
        break;
      end
    end
  endtask

  // rst_n alone while a session shifts and reads are outstanding. The APB
  // access and the new program start in the first cycle after the release.
  int unsigned stale_beats;

  task automatic reset_mid_program();
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned d;

    d = rst_mid_domain;
    while (gen_domain_patterns(d) < rst_mid_pattern) @(posedge clk);
    repeat (u_device.plant_chain_len / 2) @(posedge clk);
    for (int k = 0; k < 2000 && u_device.u_mem.pending() < rst_mid_pending; k++) @(posedge clk);
    if (u_device.u_mem.pending() < rst_mid_pending)
      fail($sformatf(
           "rst_mid: %0d bursts outstanding when rst_n is asserted, wanted %0d",
           u_device.u_mem.pending(),
           rst_mid_pending
           ));
    if (!u_device.dom_iso_req[d]) fail("rst_mid: domain not isolated when rst_n is asserted");

    @(negedge clk);
    $display("rst_mid: rst_n asserted at cycle %0d, domain %0d pattern %0d, %0d bursts pending",
             cycle, d, gen_domain_patterns(d), u_device.u_mem.pending());
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    if (!u_device.dom_iso_req[d]) fail("rst_mid: iso_req dropped during rst_n");
    for (int k = 0; k < u_device.u_fc.events.size(); k++) begin
      if (u_device.u_fc.events[k].domain == d && u_device.u_fc.events[k].verdict == VerdictPass)
        fail("rst_mid: interrupted session reported PASS");
    end
    u_device.u_fc.clear();

    @(negedge clk);
    rst_n = 1'b1;
    stale_beats = u_device.u_mem.beats;
    fork
      begin
        repeat (1000) @(posedge clk);
        stale_beats = u_device.u_mem.beats - stale_beats;
        $display("MEASURE rst_mid_beats_after_release=%0d", stale_beats);
        if (rst_mid_pending > 1 && stale_beats == 0)
          fail("rst_mid: no read beat returned after the release");
      end
    join_none
    @(posedge clk);
    u_device.u_apb.write(RegBaseKeyOff, program_base);
    u_device.u_apb.read(RegBaseKeyOff, data);
    if (data !== (program_base & 32'hFFFF_FFC0))
      fail($sformatf("rst_mid: BASE_KEY_OFF reads 0x%08h after the first access", data));
    program_registers();
    pulse_key_off();
  endtask

  // The LOS monitor counts the patterns of a LOS session
  function automatic int unsigned gen_domain_patterns(input int unsigned d);
    case (d)
      0: return los_pattern_count(0, u_device.gen_domain[0].u_monitor.patterns);
      1: return los_pattern_count(1, u_device.gen_domain[1].u_monitor.patterns);
      2: return los_pattern_count(2, u_device.gen_domain[2].u_monitor.patterns);
      default: return los_pattern_count(3, u_device.gen_domain[3].u_monitor.patterns);
    endcase
  endfunction

  task automatic arm_injection();
    /*verilator no_inline_task*/
    wait (u_device.dom_iso_req[inject_domain]);
    while (gen_domain_patterns(inject_domain) < inject_pattern) @(posedge clk);
    u_device.u_apb.write(RegInject, 32'h1 | (inject_op << 4) | (inject_domain << 8));
  endtask

  // ==========================================================================
  // Checks at the end
  // ==========================================================================

  task automatic check_verdicts();
    /*verilator no_inline_task*/
    int unsigned agree;
    int unsigned total;
    int unsigned model_mismatch;

    if (agreement_percent != 0) begin
      agree = 0;
      total = 0;
      model_mismatch = 0;
      for (int d = 0; d < NumDomains; d++) begin
        for (int i = 0; i < domain_sessions[d].size(); i++) begin
          int unsigned k = domain_sessions[d][i];
          int unsigned seen = (i < u_device.u_fc.count(d)) ? u_device.u_fc.verdict_of(d, i) : 0;
          int unsigned kyupy = session_detect[k] ? VerdictFail : VerdictPass;
          total++;
          if (seen == kyupy) agree++;
          else
            $display(
                "disagreement: session %0d domain %0d fault %s: design %s, kyupy %s",
                k,
                d,
                fault_name_of[d*65536+i],
                u_device.u_fc.verdict_name(
                    seen
                ),
                u_device.u_fc.verdict_name(
                    kyupy
                )
            );
          if (seen != session_verdict[k]) model_mismatch++;
        end
      end
      $display("MEASURE fault_agreement=%0d/%0d model_mismatches=%0d", agree, total,
               model_mismatch);
      if (agree * 100 < agreement_percent * total)
        fail($sformatf("kyupy agreement %0d of %0d below %0d%%", agree, total, agreement_percent));
      return;
    end

    for (int d = 0; d < NumDomains; d++) begin
      int unsigned expected_count = domain_sessions[d].size();
      if (u_device.u_fc.count(d) != expected_count)
        fail($sformatf(
             "domain %0d: %0d fault collector events, expected %0d",
             d,
             u_device.u_fc.count(
                 d
             ),
             expected_count
             ));
      for (int i = 0; i < expected_count && i < u_device.u_fc.count(d); i++) begin
        int unsigned k = domain_sessions[d][i];
        if (u_device.u_fc.verdict_of(d, i) != session_verdict[k])
          fail($sformatf(
               "session %0d (domain %0d): verdict %s, model %s",
               k,
               d,
               u_device.u_fc.verdict_name(
                   u_device.u_fc.verdict_of(d, i)
               ),
               u_device.u_fc.verdict_name(
                   session_verdict[k]
               )
               ));
      end
    end
  endtask

  task automatic check_registers();
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned result;

    u_device.u_apb.read(RegStatus, data);
    result = (data >> ProgResultLsb) & 7;
    if (expect_result == 0) expect_result = expect_alarm ? ProgFail : ProgPass;
    if (result != expect_result)
      fail($sformatf("PROG_RESULT %0d, expected %0d", result, expect_result));

    if (sw_start && ((data >> TriggerLsb) & 3) != TriggerSw)
      fail($sformatf("STATUS.TRIGGER %0d after a software start", (data >> TriggerLsb) & 3));

    if (!u_device.irq) fail("irq low after program end");
    u_device.u_apb.read(RegIntStatus, data);
    if (!(data & IntProgEnd)) fail("INT_STATUS.PROG_END not set");
    u_device.u_apb.write(RegIntClear, IntProgEnd);
    repeat (4) @(posedge clk);
    if (u_device.irq) fail("irq still high after INT_CLEAR");

    if (u_device.u_fc.alarm_seen != expect_alarm || u_device.fc_alarm != expect_alarm)
      fail($sformatf(
           "fc_alarm %0b (seen %0b), expected %0b",
           u_device.fc_alarm,
           u_device.u_fc.alarm_seen,
           expect_alarm
           ));
    u_device.u_apb.read(RegAlarmStatus, data);
    if (data[0] != expect_alarm) fail($sformatf("ALARM_STATUS 0x%08h", data));

    for (int d = 0; d < NumDomains; d++) begin
      int unsigned count = domain_sessions[d].size();
      u_device.u_apb.read(RegVerdict0 + 12'(4 * d), data);
      if (count > 0 && agreement_percent == 0) begin
        if (data[2:0] != session_verdict[domain_sessions[d][count-1]])
          fail($sformatf("VERDICT%0d 0x%08h", d, data));
      end
    end

    if (inject_enable) begin
      u_device.u_apb.read(RegInject, data);
      if (data[0]) fail("INJECT.ARM still set: no CRC error was injected");
      u_device.u_apb.read(RegLinkErrors, data);
      if (data != expect_link_errors)
        fail(
            $sformatf(
            "LINK_ERRORS 0x%08h after one injected error, expected 0x%08h", data, expect_link_errors
            ));
    end

    u_device.u_apb.read(RegAxiErrors, data);
    if (!u_device.u_mem.slverr_enable && data[15:0] != 0)
      fail($sformatf("AXI_ERRORS 0x%08h without error responses", data));
  endtask

  // Fail log entries against the model's first failing windows. Domains fill
  // the log concurrently, so the order is checked within each domain, and the
  // log keeps the first 16 entries that arrive.
  localparam int unsigned FailLogDepth = 16;

  task automatic check_fail_log();
    /*verilator no_inline_task*/
    logic        [31:0] word       [         4];
    int unsigned        next       [NumDomains];
    int unsigned        expected_of[NumDomains] [$];
    int unsigned        read_count;
    int unsigned        d;
    int unsigned        k;
    bit                 overflow;

    // The chain drain has read the log as the program ran
    if (chain_drains_log()) return;
    for (int e = 0; e < faillog_count; e++) expected_of[faillog_expected[e][0]].push_back(e);
    for (int n = 0; n < NumDomains; n++) next[n] = 0;
    read_count = 0;
    overflow   = 1'b0;
    for (int entry = 0; entry < FailLogDepth; entry++) begin
      u_device.u_apb.read(RegFailLog0, word[0]);
      if (!word[0][31]) break;
      u_device.u_apb.read(RegFailLog1, word[1]);
      u_device.u_apb.read(RegFailLog2, word[2]);
      u_device.u_apb.read(RegFailLog3, word[3]);
      if (word[0][30]) overflow = 1'b1;
      d = word[0][25:24];
      read_count++;
      if (next[d] >= expected_of[d].size()) begin
        fail($sformatf(
             "fail log entry %0d: domain %0d window %0d, model has no more entries",
             entry,
             d,
             word[0][15:0]
             ));
      end else begin
        k = expected_of[d][next[d]];
        if (word[0][15:0] != faillog_expected[k][1][15:0] ||
            word[1][15:0] != faillog_expected[k][2][15:0] ||
            (!faillog_expected[k][5][0] &&
             (word[2] != faillog_expected[k][3] || word[3] != faillog_expected[k][4])))
          fail($sformatf(
               {
                 "fail log entry %0d, domain %0d: window %0d last %0d sig %08h%08h, ",
                 "model window %0d last %0d sig %08h%08h"
               },
               entry,
               d,
               word[0][15:0],
               word[1][15:0],
               word[3],
               word[2],
               faillog_expected[k][1],
               faillog_expected[k][2],
               faillog_expected[k][4],
               faillog_expected[k][3]
               ));
        next[d]++;
      end
      u_device.u_apb.write(RegFailPop, 32'h1);
    end
    if (faillog_count <= FailLogDepth && read_count != faillog_count)
      fail($sformatf("fail log held %0d entries, model %0d", read_count, faillog_count));
    if (faillog_count > FailLogDepth && (read_count != FailLogDepth || !overflow))
      fail(
          $sformatf(
          "fail log held %0d entries (overflow %0b), model %0d", read_count, overflow, faillog_count
          ));
  endtask

  task automatic check_models();
    /*verilator no_inline_task*/
    int unsigned tested;

    if (u_device.u_mem.errors != 0)
      fail($sformatf("%0d memory model errors", u_device.u_mem.errors));
    if (u_device.u_apb.timeouts != 0)
      fail($sformatf("%0d APB transfers without PREADY", u_device.u_apb.timeouts));
    for (int d = 0; d < NumDomains; d++) begin
      tested = domain_sessions[d].size();
      if (u_device.responder_errors[d] != 0)
        fail($sformatf("domain %0d: %0d handshake order errors", d, u_device.responder_errors[d]));
      if (u_device.traffic_errors[d] != 0)
        fail($sformatf("domain %0d: %0d traffic errors", d, u_device.traffic_errors[d]));
      if (tested == 0) begin
        if (clock_off_cycles[d] != 0)
          fail($sformatf(
               "untested domain %0d: clock enable low for %0d cycles", d, clock_off_cycles[d]));
        if (session_index[d] != 0) fail($sformatf("untested domain %0d was isolated", d));
        if (u_device.traffic_words[d] == 0) fail($sformatf("untested domain %0d: no traffic", d));
      end else if (u_device.rst_stuck_mask[d]) begin
        if (!u_device.dom_iso_req[d]) fail($sformatf("domain %0d released without a reset", d));
      end else begin
        if (u_device.dom_iso_req[d] || u_device.dom_rst_req[d])
          fail($sformatf("domain %0d not back in function", d));
        if (u_device.responder_resets[d] < session_index[d])
          fail($sformatf(
               "domain %0d: %0d domain resets for %0d isolations",
               d,
               u_device.responder_resets[d],
               session_index[d]
               ));
      end
    end
  endtask

  task automatic report_measures();
    /*verilator no_inline_task*/
    longint stalls;
    longint patterns;

    if (init_file_of.size() != 0) begin
      $display("MEASURE plant_states_set=%0d of %0d functional_edges_before=%0d..%0d %s",
               init_count, init_file_of.size(), init_edges_min, init_edges_max, $sformatf(
               "delayed_values_scan_en_low=%0d %0d %0d %0d", u_device.delay_hits[0],
               u_device.delay_hits[1], u_device.delay_hits[2], u_device.delay_hits[3]));
      if (init_count != init_file_of.size())
        fail($sformatf("%0d plant states set, the case gives %0d", init_count,
                       init_file_of.size()));
    end

    stalls   = 0;
    patterns = 0;
    for (int d = 0; d < NumDomains; d++) begin
      stalls += u_device.stall_cycles[d];
      patterns += u_device.patterns_seen[d];
      $display("MEASURE domain=%0d isolations=%0d patterns=%0d stall_cycles=%0d max_stall=%0d %s",
               d, session_index[d], u_device.patterns_seen[d], u_device.stall_cycles[d],
               u_device.stall_max[d], $sformatf("at_pattern=%0d short=%0d",
                                                u_device.stall_pattern[d],
                                                u_device.short_intervals[d]));
    end
    $display("MEASURE cycles=%0d axi_bursts=%0d axi_beats=%0d beats_per_pattern=%0.2f", cycle,
             u_device.u_mem.bursts, u_device.u_mem.beats,
             patterns == 0 ? 0.0 : real'(u_device.u_mem.beats) / real'(patterns));
    for (int d = 0; d < NumDomains; d++) begin
      if (stall_limit != 0 && u_device.stall_max[d] > stall_limit)
        fail($sformatf(
             "domain %0d: one pattern waited %0d cycles, limit %0d",
             d,
             u_device.stall_max[d],
             stall_limit
             ));
    end
    if (stall_check && stalls != 0)
      fail($sformatf("%0d reseed stall cycles over %0d patterns, target 0", stalls, patterns));
    for (int d = 0; d < NumDomains; d++) begin
      if (u_device.short_intervals[d] != 0)
        fail($sformatf(
             "domain %0d: %0d patterns shorter than L*D+2+2S", d, u_device.short_intervals[d]));
      if (u_device.monitor_errors[d] != 0)
        fail($sformatf("domain %0d: %0d LOS sequence deviations, the first at %s", d,
                       u_device.monitor_errors[d], u_device.monitor_error(d)));
    end
  endtask

  `include "tb_top_diag.svh"
  `include "tb_top_triggers.svh"
  `include "tb_top_resets.svh"
  `include "tb_top_mem.svh"
  `include "tb_top_repair.svh"
  `include "tb_top_group.svh"
  `include "tb_top_group_err.svh"
  `include "tb_top_los.svh"
  `include "tb_top_chain.svh"
  `include "tb_top_poll_quiet.svh"
  `include "tb_top_group_power.svh"
  `include "tb_top_hold_drop.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    por_n = 1'b1;
    rst_n = 1'b1;
    trst_n = 1'b1;
    cycle = 0;
    for (int d = 0; d < NumDomains; d++) begin
      session_index[d] = 0;
      clock_off_cycles[d] = 0;
    end

    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "TEST FAILED: no +case");
    read_settings();
    read_expected();
    mem_read_settings();
    $readmemh({casedir, "/", case_name, ".mem"}, u_device.u_mem.mem);
    u_device.plant_dir = casedir;
    u_device.plants_loaded = 1'b1;
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    #1ps;
    por_n = 1'b0;
    rst_n = 1'b0;
    trst_n = 1'b0;

    repeat (20) @(posedge clk);
    por_n  = 1'b1;
    trst_n = 1'b1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if (mem_mode) mem_case();
    if (rep_kind != RepNone) repair_case();
    if (resets_kind != ResetsNone) resets_case();
    if (group_err_kind != GroupErrNone) group_err_case();
    if (quiet_enable) quiet_case();
    if (drop_enable) drop_case();
    if (chain_flow >= ChainAbort) chain_case();
    if (auth_mode != 0) auth_start();
    if (auth_mode == 2) tester_session();
    program_registers();
    fork
      if (inject_enable) arm_injection();
      if (abort_enable) run_abort();
      if (glitch_enable) run_glitch();
      if (auth_mode == 1) auth_during_program();
      if (race_enable) run_budget_race();
      if (chain_enable) chain_stimulus();
    join_none
    if (los_kind == LosAbortLaunch || los_kind == LosAbortCapture) los_abort_case();
    if (trig_mode != 0) trig_sequence();
    else start_program();
    if (rst_mid_enable) reset_mid_program();
    if (trig_mode == 0) wait_program_end(watchdog_cycles);
    repeat (50) @(posedge clk);

    diag_finish();
    chain_finish();
    hold_drop_finish();
    check_verdicts();
    check_registers();
    check_verdict_reads();
    check_fail_log();
    check_models();
    check_flip();
    check_budget();
    check_budget_race();
    check_channels();
    report_links();
    report_measures();
    los_finish();
    if (auth_mode == 1) auth_after_program();
    if (auth_mode == 2 && session_index[0] < 2)
      fail("tester: session of the tester never isolated domain 0");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    wait (por_n);
    wait (cycle > 0);
    while (cycle < watchdog_cycles + 20000) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Verdict registers after each report
  // ==========================================================================

  // Each report is followed by a read of the domain's VERDICT register. The
  // controller reset clears the register, so the reports are counted from
  // the last reset, and a read that a reset overlaps is not judged. The reads
  // wait while a boot repair case watches for software on the bus.
  int unsigned verdict_reports[NumDomains][$];
  int unsigned verdict_checked[NumDomains];
  int unsigned verdict_epoch;
  int unsigned verdict_reads;
  int unsigned verdict_skipped;
  int unsigned verdict_lag_max;
  bit          verdict_busy;

  always @(posedge clk) begin
    if (!por_n || !rst_n) begin
      for (int d = 0; d < NumDomains; d++) begin
        verdict_reports[d].delete();
        verdict_checked[d] = 0;
      end
      verdict_epoch++;
    end else if (u_device.fc_event_valid) begin
      verdict_reports[u_device.fc_event_domain].push_back(u_device.fc_event_verdict);
    end
  end

  task automatic check_verdict_register(input int unsigned d);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int unsigned epoch;
    int unsigned first;
    int unsigned last;
    int unsigned seen;

    epoch = verdict_epoch;
    first = verdict_reports[d].size();
    u_device.u_apb.read(RegVerdict0 + 12'(4 * d), data);
    last = verdict_reports[d].size();
    if (epoch != verdict_epoch || !por_n || !rst_n) begin
      verdict_skipped++;
      return;
    end
    verdict_reads++;
    seen = 0;
    for (int n = first; n <= last; n++) if (16'(n) == data[31:16]) seen = n;
    if (seen == 0) begin
      fail($sformatf("VERDICT%0d 0x%08h after report %0d: session count %0d, expected %0d", d,
                     data, first, data[31:16], first));
      verdict_checked[d] = last;
    end else begin
      if (data[2:0] != verdict_reports[d][seen-1])
        fail($sformatf("VERDICT%0d 0x%08h after report %0d: verdict %s, reported %s", d, data,
                       seen, u_device.u_fc.verdict_name(data[2:0]),
                       u_device.u_fc.verdict_name(verdict_reports[d][seen-1])));
      if (seen - verdict_checked[d] > verdict_lag_max) verdict_lag_max = seen - verdict_checked[d];
      verdict_checked[d] = seen;
    end
  endtask

  initial begin
    verdict_epoch = 0;
    verdict_reads = 0;
    verdict_skipped = 0;
    verdict_lag_max = 0;
    verdict_busy = 1'b0;
    for (int d = 0; d < NumDomains; d++) verdict_checked[d] = 0;
    forever begin
      @(posedge clk);
      if (!por_n || !rst_n || rep_watch_software) continue;
      for (int d = 0; d < NumDomains; d++) begin
        if (verdict_reports[d].size() > verdict_checked[d]) begin
          verdict_busy = 1'b1;
          check_verdict_register(d);
          verdict_busy = 1'b0;
        end
      end
    end
  end

  task automatic check_verdict_reads();
    /*verilator no_inline_task*/
    for (int k = 0; k < 200 && verdict_busy; k++) @(posedge clk);
    for (int d = 0; d < NumDomains; d++) begin
      if (verdict_checked[d] != verdict_reports[d].size())
        fail($sformatf("domain %0d: %0d of %0d reports since the last reset not seen in VERDICT%0d",
                       d, verdict_reports[d].size() - verdict_checked[d],
                       verdict_reports[d].size(), d));
    end
    $display("MEASURE verdict_reads=%0d skipped_by_reset=%0d most_reports_per_read=%0d",
             verdict_reads, verdict_skipped, verdict_lag_max);
  endtask

  `include "tb_top_cover.svh"

endmodule
