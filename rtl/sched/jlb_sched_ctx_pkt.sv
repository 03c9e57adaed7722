// ============================================================================
// jlb_sched_ctx_pkt.sv
// Request beats of the session and group contexts
// ============================================================================

module jlb_sched_ctx_pkt
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
#(
    parameter logic [DomIdxW-1:0] DomainId = '0
) (
    input  pkt_kind_e                                    ctx_pkt_start_kind,
    input  pkt_kind_e                                    ctx_pkt_kind,
    input  logic        [                4:0]            ctx_pkt_beat,
    input  desc_t                                        ctx_pkt_desc,
    input  logic        [           TagW-1:0]            ctx_pkt_tag,
    input  sess_kind_e                                   ctx_pkt_kind_session,
    input  logic        [       TimeoutW-1:0]            ctx_pkt_hs_timeout,
    input  seed_entry_t                                  ctx_pkt_seed_head,
    input  logic        [          MisrW-1:0]            ctx_pkt_golden_head,
    input  logic        [StaticMaskWords-1:0][RingW-1:0] ctx_pkt_mask_words,
    input  logic        [     RepairLenW-1:0]            ctx_pkt_entry_len_m1,
    input  logic        [     FailIndexW-1:0]            ctx_pkt_fail_index,
    input  logic        [                1:0]            ctx_pkt_chain_index,
    output chan_cmd_t                                    pkt_ctx_start_cmd,
    output logic        [                4:0]            pkt_ctx_start_payload,
    output logic        [          RingW-1:0]            pkt_ctx_beat_data
);

  localparam int unsigned BeatIndexW = 5;

  desc_mem_word0_t mem_word0;

  assign mem_word0 = desc_mem_word0_t'(ctx_pkt_desc.word0);

  // First beat
  always_comb begin
    pkt_ctx_start_cmd     = '0;
    pkt_ctx_start_cmd.dst = NodeW'(DomainId);
    pkt_ctx_start_cmd.op  = OP_WRITE;
    pkt_ctx_start_payload = '0;
    unique case (ctx_pkt_start_kind)
      PKT_CFG: begin
        pkt_ctx_start_cmd.addr = EpCfg0;
        pkt_ctx_start_payload  = BeatIndexW'(3);
      end
      PKT_CFG2: begin
        pkt_ctx_start_cmd.addr = EpCfg2;
        pkt_ctx_start_payload  = BeatIndexW'(1);
      end
      PKT_MASK: begin
        pkt_ctx_start_cmd.addr = EpMaskBase;
        pkt_ctx_start_payload  = BeatIndexW'(StaticMaskWords);
      end
      PKT_SETUP: begin
        pkt_ctx_start_cmd.addr = EpMemSetupBase;
        pkt_ctx_start_payload  = BeatIndexW'(SetupWords);
      end
      PKT_IMAGE: begin
        pkt_ctx_start_cmd.addr = EpRepairImageBase;
        pkt_ctx_start_payload  = BeatIndexW'(ImageWords);
      end
      PKT_LEN: begin
        pkt_ctx_start_cmd.addr = EpRepairLen;
        pkt_ctx_start_payload  = BeatIndexW'(1);
      end
      PKT_SEED: begin
        pkt_ctx_start_cmd.addr = EpSeedLo;
        pkt_ctx_start_payload  = BeatIndexW'(3);
      end
      PKT_SEED_GOLDEN: begin
        pkt_ctx_start_cmd.addr = EpSeedLo;
        pkt_ctx_start_payload  = BeatIndexW'(5);
      end
      PKT_GOLDEN: begin
        pkt_ctx_start_cmd.addr = EpGoldenLo;
        pkt_ctx_start_payload  = BeatIndexW'(2);
      end
      PKT_START: begin
        pkt_ctx_start_cmd.addr = EpCtrl;
        pkt_ctx_start_payload  = BeatIndexW'(1);
      end
      PKT_FAIL_READ: begin
        pkt_ctx_start_cmd.op   = OP_READ;
        pkt_ctx_start_cmd.addr = EpFailHead;
        pkt_ctx_start_cmd.len  = LenW'(MaxReadLen);
      end
      PKT_FAIL_REMOVE: begin
        pkt_ctx_start_cmd.addr = EpFailRemove;
        pkt_ctx_start_payload  = BeatIndexW'(1);
      end
      PKT_CHAIN_READ: begin
        pkt_ctx_start_cmd.op   = OP_READ;
        pkt_ctx_start_cmd.addr = EpChainBase + RegAddrW'({ctx_pkt_chain_index, 2'b00});
        pkt_ctx_start_cmd.len  = LenW'(MaxReadLen);
      end
      PKT_GO: begin
        pkt_ctx_start_cmd.addr = EpGo;
        pkt_ctx_start_payload  = BeatIndexW'(1);
      end
      default: begin
        pkt_ctx_start_cmd.op   = OP_READ;
        pkt_ctx_start_cmd.addr = EpStatus;
        pkt_ctx_start_cmd.len  = LenW'(1);
      end
    endcase
    if (pkt_ctx_start_cmd.op == OP_WRITE) pkt_ctx_start_cmd.len = LenW'(pkt_ctx_start_payload);
  end

  // Payload beats
  ep_cfg0_t cfg0_word;
  ep_cfg1_t cfg1_word;
  ep_cfg2_t cfg2_word;
  ep_ctrl_t ctrl_word;

  always_comb begin
    cfg0_word                   = '0;
    cfg0_word.reseed_interval   = ctx_pkt_desc.word0.reseed_interval;
    cfg0_word.window_reset      = ctx_pkt_desc.word0.window_reset;
    cfg0_word.launch_shift      = ctx_pkt_desc.word0.launch_shift;
    cfg0_word.chain_capture     = ctx_pkt_desc.word0.chain_capture;
    cfg0_word.settle            = ctx_pkt_desc.word0.settle;
    cfg0_word.divider_m1        = ctx_pkt_desc.word0.divider_m1;
    cfg0_word.chain_len_m1      = ctx_pkt_desc.word0.chain_len_m1;
    cfg1_word.window_len        = ctx_pkt_desc.window_len;
    cfg1_word.pattern_count     = ctx_pkt_desc.word0.pattern_count;
    cfg2_word                   = '0;
    cfg2_word.handshake_timeout = ctx_pkt_hs_timeout;
    ctrl_word                   = '0;
    ctrl_word.tag               = ctx_pkt_tag;
    ctrl_word.kind              = ctx_pkt_kind_session;
    ctrl_word.start             = 1'b1;
    if (ctx_pkt_kind_session == KIND_MEMORY) begin
      ctrl_word.mem_enable = mem_word0.mem_enable;
      ctrl_word.bg_enable  = mem_word0.bg_enable;
    end
  end

  always_comb begin
    pkt_ctx_beat_data = '0;
    unique case (ctx_pkt_kind)
      PKT_CFG: begin
        if (ctx_pkt_beat == BeatIndexW'(1)) pkt_ctx_beat_data = cfg0_word;
        else if (ctx_pkt_beat == BeatIndexW'(2)) pkt_ctx_beat_data = cfg1_word;
        else pkt_ctx_beat_data = cfg2_word;
      end
      PKT_CFG2: pkt_ctx_beat_data = cfg2_word;
      PKT_MASK, PKT_SETUP, PKT_IMAGE: pkt_ctx_beat_data = ctx_pkt_mask_words[4'(ctx_pkt_beat-1'b1)];
      PKT_LEN: pkt_ctx_beat_data = RingW'(ctx_pkt_entry_len_m1);
      PKT_SEED, PKT_SEED_GOLDEN: begin
        unique case (ctx_pkt_beat)
          BeatIndexW'(1): pkt_ctx_beat_data = ctx_pkt_seed_head.prpg_seed[31:0];
          BeatIndexW'(2): pkt_ctx_beat_data = ctx_pkt_seed_head.prpg_seed[63:32];
          BeatIndexW'(3): pkt_ctx_beat_data = ctx_pkt_seed_head.mask_seed;
          BeatIndexW'(4): pkt_ctx_beat_data = ctx_pkt_golden_head[31:0];
          default:        pkt_ctx_beat_data = ctx_pkt_golden_head[63:32];
        endcase
      end
      PKT_GOLDEN: begin
        if (ctx_pkt_beat == BeatIndexW'(1)) pkt_ctx_beat_data = ctx_pkt_golden_head[31:0];
        else pkt_ctx_beat_data = ctx_pkt_golden_head[63:32];
      end
      PKT_START: pkt_ctx_beat_data = ctrl_word;
      PKT_FAIL_REMOVE: pkt_ctx_beat_data = RingW'(ctx_pkt_fail_index);
      PKT_GO: pkt_ctx_beat_data = RingW'(1);
      default: pkt_ctx_beat_data = '0;
    endcase
  end

  // Only the fields sent in a request are used
  logic unused_inputs;
  assign unused_inputs = ^{ctx_pkt_desc.seed_addr, ctx_pkt_desc.golden_addr,
                           ctx_pkt_desc.mask_addr, ctx_pkt_desc.chain_addr,
                           ctx_pkt_desc.word0.domain, ctx_pkt_desc.word0.last,
                           ctx_pkt_desc.word0.weight, ctx_pkt_desc.word0.kind,
                           ctx_pkt_desc.word0.members, ctx_pkt_desc.word0.reserved1,
                           ctx_pkt_desc.word0.reserved2, mem_word0.reserved3, mem_word0.members,
                           mem_word0.reserved1, mem_word0.reserved0, mem_word0.weight,
                           mem_word0.last, mem_word0.reserved2, mem_word0.kind,
                           mem_word0.domain};

endmodule
