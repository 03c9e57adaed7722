// ============================================================================
// jlb_ep_regs.sv
// Endpoint register file, buffers and read port
// ============================================================================

module jlb_ep_regs
  import jlb_pkg::*;
#(
    parameter logic [NodeW-1:0] DomainId       = '0,
    parameter logic             ScanEnOneCycle = 1'b1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // link requests
    input  logic                                            link_ep_wr_valid,
    input  logic                                            link_ep_wr_last,
    input  logic                                            link_ep_wr_group,
    input  logic            [      RegAddrW-1:0]            link_ep_wr_addr,
    input  logic            [         RingW-1:0]            link_ep_wr_data,
    output resp_code_e                                      ep_link_wr_code,
    input  logic                                            link_ep_rd_valid,
    input  logic            [      RegAddrW-1:0]            link_ep_rd_addr,
    input  logic            [               2:0]            link_ep_rd_len,
    output logic            [    MaxReadLen-1:0][RingW-1:0] ep_link_rd_data,
    output resp_code_e                                      ep_link_rd_code,
    // session
    input  logic                                            sess_regs_active,
    input  logic                                            sess_regs_abort,
    input  logic                                            sess_regs_end_p,
    input  status_word_t                                    sess_regs_status,
    input  logic            [          TagW-1:0]            sess_regs_tag,
    input  logic            [      PatternW-1:0]            sess_regs_seeds_used,
    input  logic            [       WindowW-1:0]            sess_regs_goldens_used,
    input  logic            [       WindowW-1:0]            sess_regs_windows_failed,
    input  logic            [      PatternW-1:0]            sess_regs_patterns_done,
    input  logic                                            sess_regs_dp_started,
    input  logic                                            sess_regs_mem_started,
    output logic                                            regs_sess_start_p,
    output logic            [          TagW-1:0]            regs_sess_start_tag,
    output sess_kind_e                                      regs_sess_start_kind,
    output logic                                            regs_sess_start_group,
    output logic                                            regs_sess_go_p,
    output logic                                            regs_sess_overflow_p,
    // datapath
    output session_cfg_t                                    ep_dp_cfg,
    output logic            [      TimeoutW-1:0]            ep_iso_timeout,
    output logic                                            ep_dp_seed_valid,
    output seed_entry_t                                     ep_dp_seed,
    input  logic                                            seq_ep_seed_pop_p,
    input  logic                                            seq_ep_busy,
    input  logic                                            seq_ep_stall,
    output logic                                            ep_cmp_golden_valid,
    output logic            [         MisrW-1:0]            ep_cmp_golden,
    input  logic                                            cmp_ep_golden_pop_p,
    input  logic                                            cmp_ep_idle,
    input  logic                                            cmp_ep_fail_valid,
    input  fail_entry_t                                     cmp_ep_fail_head,
    input  logic            [    FailIndexW-1:0]            cmp_ep_fail_head_index,
    input  logic            [    FailCountW-1:0]            cmp_ep_fail_count,
    input  logic                                            cmp_ep_fail_overflow,
    input  logic                                            cmp_ep_fail_head_chain,
    input  logic            [     NumChains-1:0]            cmp_ep_chain_head,
    input  logic            [   ChainCountW-1:0]            cmp_ep_chain_count,
    input  logic            [         MisrW-1:0]            cmp_ep_snapshot,
    output logic                                            ep_cmp_fail_remove_p,
    output logic            [    FailIndexW-1:0]            ep_cmp_fail_remove_index,
    output logic            [     NumChains-1:0]            ep_dp_static_mask,
    // memory engine
    output mem_setup_t                                      ep_mbist_setup,
    output logic            [   NumMemories-1:0]            ep_mbist_mem_enable,
    output logic            [NumBackgrounds-1:0]            ep_mbist_bg_enable,
    input  logic            [   NumMemories-1:0]            mbist_ep_fail_flags,
    input  logic            [ MemFailReadsW-1:0]            mbist_ep_fail_reads,
    input  logic                                            mbist_ep_fail_valid,
    input  mem_fail_entry_t                                 mbist_ep_fail_head,
    input  logic            [    FailIndexW-1:0]            mbist_ep_fail_head_index,
    input  logic            [    FailCountW-1:0]            mbist_ep_fail_count,
    input  logic                                            mbist_ep_fail_overflow,
    output logic                                            ep_mbist_fail_remove_p,
    output logic            [    FailIndexW-1:0]            ep_mbist_fail_remove_index,
    // repair chain
    output logic            [  RepairLenMax-1:0]            ep_bisr_image,
    output logic            [    RepairLenW-1:0]            ep_bisr_len_m1,
    input  logic                                            bisr_ep_mismatch,
    input  logic                                            bisr_ep_updated,
    input  logic            [    RepairLenW-1:0]            bisr_ep_first_mismatch
);

  // ==========================================================================
  // Reset values and constants
  // ==========================================================================

  localparam logic [RingW-1:0] IdValue = 32'h4A4C_0000;
  localparam logic [TimeoutW-1:0] TimeoutReset = 16'hFFFF;
  localparam int unsigned MaskWordW = 32;
  localparam int unsigned MaskIdxW = $clog2(StaticMaskWords);
  localparam int unsigned SetupIdxW = $clog2(SetupWords);
  localparam int unsigned ImageIdxW = $clog2(ImageWords);
  localparam int unsigned ChainIdxW = $clog2(ChainWords);
  localparam int unsigned ElemWordBase = NumMemories;
  localparam int unsigned ElemCountWord = ElemWordBase + MaxElements / 2;

  localparam ep_cfg0_t Cfg0Reset = '{
      reseed_interval: ReseedW'(1),
      chain_capture: 1'b0,
      launch_shift: 1'b0,
      window_reset: 1'b0,
      settle: '0,
      divider_m1: '0,
      chain_len_m1: '0,
      reserved0: '0
  };

  localparam ep_cfg1_t Cfg1Reset = '{window_len: WindowW'(1), pattern_count: PatternW'(1)};

  localparam ep_cfg2_t Cfg2Reset = '{reserved: '0, handshake_timeout: TimeoutReset};

  // ==========================================================================
  // Write decode
  // ==========================================================================

  ep_cfg0_t                                        cfg0_q;
  ep_cfg1_t                                        cfg1_q;
  ep_cfg2_t                                        cfg2_q;
  logic       [StaticMaskWords-1:0][MaskWordW-1:0] mask_q;
  logic       [          RingW-1:0]                seed_lo_q;
  logic       [          RingW-1:0]                seed_hi_q;
  logic       [          RingW-1:0]                golden_lo_q;

  logic                                            seed_full;
  logic       [                1:0]                seed_count;
  logic       [                1:0]                golden_count;
  logic                                            golden_full;
  logic                                            wr_mask;
  logic                                            wr_setup;
  logic                                            wr_image;
  logic                                            cfg_invalid;
  logic                                            mem_start_invalid;
  logic                                            start_invalid;
  logic                                            launch_refused;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved EP_CTRL fields ignored on write
  ep_ctrl_t                                        wr_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  resp_code_e                                      word_code;
  logic                                            cfg_write;
  logic                                            mask_write;
  logic                                            setup_write;
  logic                                            image_write;
  logic                                            len_write;
  logic                                            seed_lo_write;
  logic                                            seed_hi_write;
  logic                                            seed_push;
  logic                                            golden_lo_write;
  logic                                            golden_push;
  logic                                            start_write;
  logic                                            remove_write;
  logic                                            go_write;
  logic                                            push_refused;
  logic                                            push_discard;
  logic                                            member_q;

  mem_setup_t                                      setup_q;

  assign wr_mask = (link_ep_wr_addr[RegAddrW-1:MaskIdxW] == EpMaskBase[RegAddrW-1:MaskIdxW]);
  assign wr_setup = (link_ep_wr_addr[RegAddrW-1:SetupIdxW] == EpMemSetupBase[RegAddrW-1:SetupIdxW]);
  assign wr_image = (link_ep_wr_addr[RegAddrW-1:ImageIdxW] ==
      EpRepairImageBase[RegAddrW-1:ImageIdxW]);
  assign wr_ctrl = ep_ctrl_t'(link_ep_wr_data);

  // Group pushes to an endpoint outside the group are acknowledged and dropped
  assign push_discard = link_ep_wr_group && !member_q;

  assign cfg_invalid = (cfg1_q.pattern_count == '0) || (cfg1_q.window_len == '0) ||
      (cfg0_q.reseed_interval == '0);

  // START checks of the session kinds
  logic [MaxElements-1:0] elem_invalid;

  for (genvar elem = 0; elem < MaxElements; elem++) begin : g_elem_check
    logic used;
    if (elem == 0) begin : g_first
      assign used = 1'b1;
    end else begin : g_later
      assign used = (setup_q.elem_count_m1 >= ElemIdxW'(elem));
    end
    assign elem_invalid[elem] = used && (setup_q.elements[elem].op_count_m1 >= 3'(MaxElemOps));
  end

  assign mem_start_invalid = (wr_ctrl.mem_enable == '0) || (wr_ctrl.bg_enable == '0) ||
      (elem_invalid != '0);

  // A domain whose scan enable needs more than one cycle runs only LOC with
  // a settle of 1 or 2. The check reads only EP_CFG0 flops, which a WRITE
  // updates before any later word of it reaches EP_CTRL.
  assign launch_refused = !ScanEnOneCycle && (cfg0_q.launch_shift || (cfg0_q.settle == '0));

  always_comb begin
    unique case (wr_ctrl.kind)
      KIND_LOGIC:  start_invalid = cfg_invalid;
      KIND_MEMORY: start_invalid = mem_start_invalid;
      KIND_REPAIR: start_invalid = link_ep_wr_group;
      default:     start_invalid = 1'b1;
    endcase
  end

  always_comb begin
    word_code       = RESP_OK;
    cfg_write       = 1'b0;
    mask_write      = 1'b0;
    setup_write     = 1'b0;
    image_write     = 1'b0;
    len_write       = 1'b0;
    seed_lo_write   = 1'b0;
    seed_hi_write   = 1'b0;
    seed_push       = 1'b0;
    golden_lo_write = 1'b0;
    golden_push     = 1'b0;
    start_write     = 1'b0;
    remove_write    = 1'b0;
    go_write        = 1'b0;
    push_refused    = 1'b0;
    if (wr_mask || wr_setup || wr_image) begin
      if (sess_regs_active) begin
        word_code = RESP_BUSY;
      end else begin
        mask_write  = wr_mask;
        setup_write = wr_setup;
        image_write = wr_image;
      end
    end else begin
      unique case (link_ep_wr_addr)
        EpCfg0, EpCfg1, EpCfg2: begin
          if (sess_regs_active) begin
            word_code = RESP_BUSY;
          end else begin
            cfg_write = 1'b1;
          end
        end
        EpRepairLen: begin
          if (sess_regs_active) begin
            word_code = RESP_BUSY;
          end else begin
            len_write = 1'b1;
          end
        end
        EpSeedLo: seed_lo_write = 1'b1;
        EpSeedHi: seed_hi_write = 1'b1;
        EpSeedPush: begin
          if (push_discard) begin
            word_code = RESP_OK;
          end else if (seed_full) begin
            word_code = RESP_OVERFLOW;
            push_refused = 1'b1;
          end else begin
            seed_push = 1'b1;
          end
        end
        EpGoldenLo: golden_lo_write = 1'b1;
        EpGoldenPush: begin
          if (push_discard) begin
            word_code = RESP_OK;
          end else if (golden_full) begin
            word_code = RESP_OVERFLOW;
            push_refused = 1'b1;
          end else begin
            golden_push = 1'b1;
          end
        end
        EpCtrl: begin
          if (!wr_ctrl.start) begin
            word_code = RESP_OK;
          end else if (sess_regs_abort && link_ep_wr_group) begin
            // A member leaving under its abort line must not fail the group
            word_code = RESP_OK;
          end else if (sess_regs_abort || start_invalid) begin
            word_code = RESP_REFUSED;
          end else if (sess_regs_active) begin
            word_code = RESP_BUSY;
          end else if ((wr_ctrl.kind == KIND_LOGIC) && launch_refused) begin
            word_code = RESP_SCAN_EN;
          end else begin
            start_write = 1'b1;
          end
        end
        EpFailRemove: remove_write = 1'b1;
        EpGo: go_write = 1'b1;
        default: word_code = RESP_BAD_ADDR;
      endcase
    end
  end

  // ==========================================================================
  // Write response code
  // ==========================================================================

  resp_code_e wr_code_acc_q;
  resp_code_e wr_code_merged;
  logic       wr_applied;

  assign wr_applied = link_ep_wr_valid;
  assign wr_code_merged = (word_code > wr_code_acc_q) ? word_code : wr_code_acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_code_acc_q <= RESP_OK;
    end else if (wr_applied) begin
      wr_code_acc_q <= link_ep_wr_last ? RESP_OK : wr_code_merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_link_wr_code <= RESP_OK;
    end else if (wr_applied && link_ep_wr_last) begin
      ep_link_wr_code <= wr_code_merged;
    end
  end

  // ==========================================================================
  // Configuration and mask
  // ==========================================================================

  logic buf_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg0_q <= Cfg0Reset;
      cfg1_q <= Cfg1Reset;
      cfg2_q <= Cfg2Reset;
    end else if (wr_applied && cfg_write) begin
      if (link_ep_wr_addr == EpCfg0) begin
        cfg0_q <= ep_cfg0_t'(link_ep_wr_data);
        cfg0_q.reserved0 <= '0;
      end
      if (link_ep_wr_addr == EpCfg1) begin
        cfg1_q <= ep_cfg1_t'(link_ep_wr_data);
      end
      if (link_ep_wr_addr == EpCfg2) begin
        cfg2_q <= ep_cfg2_t'(link_ep_wr_data);
        cfg2_q.reserved <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (wr_applied && mask_write) begin
      mask_q[link_ep_wr_addr[MaskIdxW-1:0]] <= link_ep_wr_data;
    end
  end

  assign ep_dp_static_mask = mask_q;
  assign ep_iso_timeout = cfg2_q.handshake_timeout;

  always_comb begin
    ep_dp_cfg = '0;
    ep_dp_cfg.pattern_count = cfg1_q.pattern_count;
    ep_dp_cfg.window_len = cfg1_q.window_len;
    ep_dp_cfg.chain_len_m1 = cfg0_q.chain_len_m1;
    ep_dp_cfg.divider_m1 = cfg0_q.divider_m1;
    ep_dp_cfg.settle = cfg0_q.settle;
    ep_dp_cfg.window_reset = cfg0_q.window_reset;
    ep_dp_cfg.reseed_interval = cfg0_q.reseed_interval;
    ep_dp_cfg.launch_shift = cfg0_q.launch_shift;
    ep_dp_cfg.chain_capture = cfg0_q.chain_capture;
  end

  // ==========================================================================
  // Memory setup block and repair image
  // ==========================================================================

  // Reserved bits of the setup block are not kept and read as zero
  localparam logic [RingW-1:0] MemCfgWordMask = 32'h333F_FFFF;
  localparam logic [RingW-1:0] ElemWordMask = 32'hFFFF_FFFF;
  localparam logic [RingW-1:0] ElemCountMask = RingW'((1 << ElemIdxW) - 1);

  logic [SetupWords-1:0][RingW-1:0] setup_words;
  logic [     RingW-1:0]            setup_word_mask;
  logic [ImageWords-1:0][RingW-1:0] image_q;
  logic [RepairLenW-1:0]            len_m1_q;

  assign setup_words = setup_q;

  always_comb begin
    if (link_ep_wr_addr[SetupIdxW-1:0] < SetupIdxW'(ElemWordBase)) begin
      setup_word_mask = MemCfgWordMask;
    end else if (link_ep_wr_addr[SetupIdxW-1:0] < SetupIdxW'(ElemCountWord)) begin
      setup_word_mask = ElemWordMask;
    end else if (link_ep_wr_addr[SetupIdxW-1:0] == SetupIdxW'(ElemCountWord)) begin
      setup_word_mask = ElemCountMask;
    end else begin
      setup_word_mask = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= '0;
    end else if (wr_applied && setup_write) begin
      setup_q[RingW*link_ep_wr_addr[SetupIdxW-1:0]+:RingW] <= link_ep_wr_data & setup_word_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_q <= '0;
    end else if (wr_applied && image_write) begin
      image_q[link_ep_wr_addr[ImageIdxW-1:0]] <= link_ep_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_m1_q <= '0;
    end else if (wr_applied && len_write) begin
      len_m1_q <= link_ep_wr_data[RepairLenW-1:0];
    end
  end

  assign ep_mbist_setup = setup_q;
  assign ep_bisr_image  = image_q;
  assign ep_bisr_len_m1 = len_m1_q;

  // ==========================================================================
  // Group member flag
  // ==========================================================================

  logic member_write;

  // Configuration, mask and setup writes from the group stream make this
  // endpoint a member. Its own writes or the end of its session take it out.
  assign member_write = wr_applied && (cfg_write || mask_write || setup_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= 1'b0;
    end else if (sess_regs_end_p) begin
      member_q <= 1'b0;
    end else if (member_write) begin
      member_q <= link_ep_wr_group;
    end
  end

  // ==========================================================================
  // Seed and golden buffers
  // ==========================================================================

  seed_entry_t             seed_push_entry;
  logic        [MisrW-1:0] golden_push_entry;

  // Buffers are held empty while the abort line is high
  assign buf_flush = sess_regs_end_p || sess_regs_abort ||
      (wr_applied && (cfg_write || mask_write));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_lo_q   <= '0;
      seed_hi_q   <= '0;
      golden_lo_q <= '0;
    end else if (wr_applied) begin
      if (seed_lo_write) begin
        seed_lo_q <= link_ep_wr_data;
      end
      if (seed_hi_write) begin
        seed_hi_q <= link_ep_wr_data;
      end
      if (golden_lo_write) begin
        golden_lo_q <= link_ep_wr_data;
      end
    end
  end

  always_comb begin
    seed_push_entry.prpg_seed = {seed_hi_q, seed_lo_q};
    seed_push_entry.mask_seed = link_ep_wr_data;
    golden_push_entry = {link_ep_wr_data, golden_lo_q};
  end

  jlb_ep_buf #(
      .Width($bits(seed_entry_t))
  ) u_seed_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .buf_push     (wr_applied && seed_push),
      .buf_push_data(seed_push_entry),
      .buf_pop      (seq_ep_seed_pop_p),
      .buf_flush    (buf_flush),
      .buf_valid    (ep_dp_seed_valid),
      .buf_head     (ep_dp_seed),
      .buf_count    (seed_count),
      .buf_full     (seed_full)
  );

  jlb_ep_buf #(
      .Width(MisrW)
  ) u_golden_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .buf_push     (wr_applied && golden_push),
      .buf_push_data(golden_push_entry),
      .buf_pop      (cmp_ep_golden_pop_p),
      .buf_flush    (buf_flush),
      .buf_valid    (ep_cmp_golden_valid),
      .buf_head     (ep_cmp_golden),
      .buf_count    (golden_count),
      .buf_full     (golden_full)
  );

  // ==========================================================================
  // Control, overflow and fail FIFO removal
  // ==========================================================================

  sess_kind_e                      ctrl_kind_q;
  logic       [   NumMemories-1:0] ctrl_mem_enable_q;
  logic       [NumBackgrounds-1:0] ctrl_bg_enable_q;
  ep_ctrl_t                        ctrl_word;
  sess_kind_e                      kind_next;
  logic                            remove_mem;

  assign regs_sess_start_p = wr_applied && start_write;
  assign regs_sess_start_tag = wr_ctrl.tag;
  assign regs_sess_start_kind = wr_ctrl.kind;
  assign regs_sess_start_group = link_ep_wr_group;
  assign regs_sess_go_p = wr_applied && go_write && link_ep_wr_data[0];
  assign regs_sess_overflow_p = wr_applied && push_refused;

  // Fields of the last accepted START; the tag is kept by the session
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_kind_q       <= KIND_LOGIC;
      ctrl_mem_enable_q <= '0;
      ctrl_bg_enable_q  <= '0;
    end else if (regs_sess_start_p) begin
      ctrl_kind_q       <= wr_ctrl.kind;
      ctrl_mem_enable_q <= wr_ctrl.mem_enable;
      ctrl_bg_enable_q  <= wr_ctrl.bg_enable;
    end
  end

  always_comb begin
    ctrl_word = '0;
    ctrl_word.kind = ctrl_kind_q;
    ctrl_word.tag = sess_regs_tag;
    ctrl_word.mem_enable = ctrl_mem_enable_q;
    ctrl_word.bg_enable = ctrl_bg_enable_q;
  end

  assign ep_mbist_mem_enable = ctrl_mem_enable_q;
  assign ep_mbist_bg_enable = ctrl_bg_enable_q;

  // A remove goes to the fail FIFO of the kind of the last accepted START,
  // including a START applied earlier in the same WRITE
  assign kind_next = regs_sess_start_p ? wr_ctrl.kind : ctrl_kind_q;
  assign remove_mem = (kind_next == KIND_MEMORY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_cmp_fail_remove_p   <= 1'b0;
      ep_mbist_fail_remove_p <= 1'b0;
    end else begin
      ep_cmp_fail_remove_p   <= wr_applied && remove_write && !remove_mem;
      ep_mbist_fail_remove_p <= wr_applied && remove_write && remove_mem;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_cmp_fail_remove_index   <= '0;
      ep_mbist_fail_remove_index <= '0;
    end else if (wr_applied && remove_write) begin
      ep_cmp_fail_remove_index   <= link_ep_wr_data[FailIndexW-1:0];
      ep_mbist_fail_remove_index <= link_ep_wr_data[FailIndexW-1:0];
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  logic [MaxReadLen-1:0][RingW-1:0] rd_word;
  logic [MaxReadLen-1:0]            rd_unmapped;
  logic                             fail_visible;
  logic [     RingW-1:0]            buffers_word;
  logic [           3:0][RingW-1:0] logic_head_words;
  logic [           3:0][RingW-1:0] mem_head_words;
  logic [           3:0][RingW-1:0] fail_head_words;
  logic [     RingW-1:0]            mem_result_word;
  logic [     RingW-1:0]            repair_result_word;
  logic [ChainWords-1:0][RingW-1:0] chain_words;
  logic                             chain_visible;

  assign fail_visible = sess_regs_dp_started && cmp_ep_fail_valid;

  // Fail head of each kind
  always_comb begin
    logic_head_words = '0;
    logic_head_words[0][31] = fail_visible;
    logic_head_words[0][30] = sess_regs_dp_started && cmp_ep_fail_overflow;
    logic_head_words[0][28] = fail_visible && cmp_ep_fail_head_chain;
    logic_head_words[0][23:16] = cmp_ep_fail_head_index;
    logic_head_words[0][15:0] = cmp_ep_fail_head.window_index;
    logic_head_words[1][19:16] = sess_regs_dp_started ? cmp_ep_fail_count : FailCountW'(0);
    logic_head_words[1][15:0] = cmp_ep_fail_head.last_pattern;
    logic_head_words[2] = cmp_ep_fail_head.signature[31:0];
    logic_head_words[3] = cmp_ep_fail_head.signature[63:32];
  end

  always_comb begin
    mem_head_words = '0;
    mem_head_words[0][31] = sess_regs_mem_started && mbist_ep_fail_valid;
    mem_head_words[0][30] = sess_regs_mem_started && mbist_ep_fail_overflow;
    mem_head_words[0][29] = 1'b1;
    mem_head_words[0][23:16] = mbist_ep_fail_head_index;
    mem_head_words[0][15:0] = mbist_ep_fail_head.address;
    mem_head_words[1][19:16] = sess_regs_mem_started ? mbist_ep_fail_count : FailCountW'(0);
    mem_head_words[1][14:12] = mbist_ep_fail_head.operation;
    mem_head_words[1][10:8] = mbist_ep_fail_head.element;
    mem_head_words[1][5:4] = mbist_ep_fail_head.background;
    mem_head_words[1][2:0] = mbist_ep_fail_head.memory;
    mem_head_words[2] = mbist_ep_fail_head.fail_bits[31:0];
    mem_head_words[3] = mbist_ep_fail_head.fail_bits[63:32];
  end

  // Nothing of the previous session's log shows between START and the engine start
  always_comb begin
    fail_head_words = '0;
    if (ctrl_kind_q == KIND_MEMORY) begin
      if (sess_regs_mem_started) fail_head_words = mem_head_words;
    end else if (sess_regs_dp_started) begin
      fail_head_words = logic_head_words;
    end
  end

  // The chain flag gates each selected word rather than the whole vector, so
  // it stays off the 512-bit word select
  assign chain_words = cmp_ep_chain_head;
  assign chain_visible = fail_head_words[0][28];

  always_comb begin
    mem_result_word = '0;
    mem_result_word[31:8] = mbist_ep_fail_reads;
    mem_result_word[7:0] = mbist_ep_fail_flags;
    repair_result_word = '0;
    repair_result_word[24:16] = bisr_ep_first_mismatch;
    repair_result_word[1] = bisr_ep_mismatch;
    repair_result_word[0] = bisr_ep_updated;
  end

  always_comb begin
    buffers_word = '0;
    buffers_word[1:0] = seed_count;
    buffers_word[9:8] = golden_count;
    buffers_word[16] = seq_ep_busy;
    buffers_word[17] = seq_ep_stall;
    buffers_word[18] = cmp_ep_idle;
    buffers_word[21:20] = sess_regs_dp_started ? cmp_ep_chain_count : ChainCountW'(0);
  end

  for (genvar port = 0; port < MaxReadLen; port++) begin : g_read
    logic [RegAddrW-1:0] addr;
    logic                used;

    assign addr = link_ep_rd_addr + RegAddrW'(port);
    assign used = (3'(port) < link_ep_rd_len);

    always_comb begin
      rd_word[port] = '0;
      rd_unmapped[port] = 1'b0;
      if (addr[RegAddrW-1:MaskIdxW] == EpMaskBase[RegAddrW-1:MaskIdxW]) begin
        rd_word[port] = mask_q[addr[MaskIdxW-1:0]];
      end else if (addr[RegAddrW-1:SetupIdxW] == EpMemSetupBase[RegAddrW-1:SetupIdxW]) begin
        rd_word[port] = setup_words[addr[SetupIdxW-1:0]];
      end else if (addr[RegAddrW-1:ImageIdxW] == EpRepairImageBase[RegAddrW-1:ImageIdxW]) begin
        rd_word[port] = image_q[addr[ImageIdxW-1:0]];
      end else if (addr[RegAddrW-1:ChainIdxW] == EpChainBase[RegAddrW-1:ChainIdxW]) begin
        rd_word[port] = chain_visible ? chain_words[addr[ChainIdxW-1:0]] : '0;
      end else begin
        unique case (addr)
          EpId: rd_word[port] = IdValue | RingW'(DomainId);
          EpCfg0: rd_word[port] = cfg0_q;
          EpCfg1: rd_word[port] = cfg1_q;
          EpCfg2: rd_word[port] = cfg2_q;
          EpSeedLo: rd_word[port] = seed_lo_q;
          EpSeedHi: rd_word[port] = seed_hi_q;
          EpSeedPush: rd_word[port] = '0;
          EpGoldenLo: rd_word[port] = golden_lo_q;
          EpGoldenPush: rd_word[port] = '0;
          EpCtrl: rd_word[port] = ctrl_word;
          EpStatus: rd_word[port] = sess_regs_status;
          EpCounts0: rd_word[port] = {sess_regs_goldens_used, sess_regs_seeds_used};
          EpCounts1: rd_word[port] = {sess_regs_windows_failed, sess_regs_patterns_done};
          EpFailRemove: rd_word[port] = '0;
          EpGo: rd_word[port] = '0;
          EpBuffers: rd_word[port] = buffers_word;
          EpFailHead: rd_word[port] = fail_head_words[0];
          EpFailHead + RegAddrW'(1): rd_word[port] = fail_head_words[1];
          EpFailHead + RegAddrW'(2): rd_word[port] = fail_head_words[2];
          EpFailHead + RegAddrW'(3): rd_word[port] = fail_head_words[3];
          EpSignature: rd_word[port] = cmp_ep_snapshot[31:0];
          EpSignature + RegAddrW'(1): rd_word[port] = cmp_ep_snapshot[63:32];
          EpRepairLen: rd_word[port] = RingW'(len_m1_q);
          EpMemResult: rd_word[port] = mem_result_word;
          EpRepairResult: rd_word[port] = repair_result_word;
          default: rd_unmapped[port] = 1'b1;
        endcase
      end
      if (!used) begin
        rd_word[port] = '0;
        rd_unmapped[port] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_link_rd_data <= '0;
      ep_link_rd_code <= RESP_OK;
    end else if (link_ep_rd_valid) begin
      ep_link_rd_data <= rd_word;
      ep_link_rd_code <= (rd_unmapped != '0) ? RESP_BAD_ADDR : RESP_OK;
    end
  end

endmodule
