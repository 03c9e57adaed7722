// ============================================================================
// jlb_pkg.sv
// Shared widths, packet layouts and unit interfaces
// ============================================================================

// Every unit that imports the package uses only some of its constants
// verilator lint_off UNUSEDPARAM
package jlb_pkg;

  // ==========================================================================
  // Block dimensions
  // ==========================================================================

  localparam int unsigned NumDomains = 4;
  localparam int unsigned DomIdxW = 2;
  localparam int unsigned NumChains = 512;
  localparam int unsigned ChainLenMax = 256;
  localparam int unsigned ChainLenW = 8;  // L - 1
  localparam int unsigned DividerW = 3;  // D - 1
  localparam int unsigned SettleW = 2;
  localparam int unsigned PatternW = 16;
  localparam int unsigned WindowW = 16;
  localparam int unsigned ReseedW = 8;
  localparam int unsigned WeightW = 8;
  localparam int unsigned BudgetW = 10;
  localparam int unsigned TagW = 8;
  localparam int unsigned TimeoutW = 16;

  localparam int unsigned PrpgW = 64;
  localparam int unsigned MaskPrpgW = 32;
  localparam int unsigned CompW = 64;
  localparam int unsigned MisrW = 64;
  localparam int unsigned StaticMaskWords = NumChains / 32;

  localparam int unsigned SeedBufDepth = 2;
  localparam int unsigned GoldenBufDepth = 2;
  localparam int unsigned FailFifoDepth = 8;
  localparam int unsigned FailIndexW = 8;
  localparam int unsigned FailCountW = 4;
  localparam int unsigned ChainBufDepth = 2;
  localparam int unsigned ChainCountW = 2;
  localparam int unsigned ChainWords = NumChains / 32;

  // ==========================================================================
  // Ring link
  // ==========================================================================

  localparam int unsigned RingW = 32;
  localparam int unsigned NodeW = 4;
  localparam int unsigned SeqW = 4;
  localparam int unsigned LenW = 5;
  localparam int unsigned RegAddrW = 11;
  localparam int unsigned CrcW = 16;
  localparam int unsigned RespCodeW = 16;
  localparam int unsigned MaxPayload = 16;
  localparam int unsigned MaxReadLen = 4;
  localparam int unsigned MaxPacketWords = MaxPayload + 2;
  localparam int unsigned WindowDepth = 4;
  localparam int unsigned ReplayWords = 32;

  localparam logic [NodeW-1:0] HostNode = 4'hF;
  localparam logic [CrcW-1:0] CrcPoly = 16'h1021;
  localparam logic [CrcW-1:0] CrcInit = 16'hFFFF;

  typedef struct packed {
    logic             valid;
    logic             sop;
    logic             eop;
    logic [RingW-1:0] data;
  } ring_flit_t;

  typedef enum logic [3:0] {
    OP_WRITE  = 4'h1,
    OP_READ   = 4'h2,
    OP_SYNC   = 4'h3,
    OP_GWRITE = 4'h4,
    OP_GSYNC  = 4'h5,
    OP_STATUS = 4'h8,
    OP_NACK   = 4'h9,
    OP_RDATA  = 4'hA
  } pkt_op_e;

  typedef struct packed {
    logic [NodeW-1:0]    dst;
    logic [NodeW-1:0]    src;
    pkt_op_e             op;
    logic [SeqW-1:0]     seq;
    logic [LenW-1:0]     len;
    logic [RegAddrW-1:0] addr;
  } pkt_hdr_t;

  typedef enum logic [RespCodeW-1:0] {
    RESP_OK       = 16'h0000,
    RESP_OVERFLOW = 16'h0001,
    RESP_BUSY     = 16'h0002,
    RESP_BAD_ADDR = 16'h0003,
    RESP_REFUSED  = 16'h0004,
    RESP_BAD_LEN  = 16'h0005,
    RESP_SCAN_EN  = 16'h0006
  } resp_code_e;

  typedef struct packed {
    resp_code_e      code;
    logic [CrcW-1:0] crc;
  } pkt_trl_t;

  // Group requests carry the member mask in dst and a group seq
  function automatic logic is_group_op(input pkt_op_e op);
    return (op == OP_GWRITE) || (op == OP_GSYNC);
  endfunction

  // Response addr field: group acknowledgement in the low bits
  typedef struct packed {
    logic [RegAddrW-SeqW-1:0] reserved;
    logic [SeqW-1:0]          gack;
  } resp_addr_t;

  // CRC-16, polynomial 0x1021, most significant data bit first
  function automatic logic [CrcW-1:0] crc16_step(input logic [CrcW-1:0] crc_in,
                                                 input logic [RingW-1:0] data_in,
                                                 input int unsigned bits_in);
    logic [CrcW-1:0] crc;
    logic            feedback;
    crc = crc_in;
    for (int i = RingW - 1; i >= 0; i--) begin
      if (i >= RingW - bits_in) begin
        feedback = crc[CrcW-1] ^ data_in[i];
        crc = {crc[CrcW-2:0], 1'b0};
        if (feedback) crc = crc ^ CrcPoly;
      end
    end
    return crc;
  endfunction

  // ==========================================================================
  // Session state and verdicts
  // ==========================================================================

  typedef enum logic [2:0] {
    VERDICT_NONE    = 3'd0,
    VERDICT_PASS    = 3'd1,
    VERDICT_FAIL    = 3'd2,
    VERDICT_ABORT   = 3'd3,
    VERDICT_ERROR   = 3'd4,
    VERDICT_NOT_RUN = 3'd5
  } verdict_e;

  typedef enum logic [2:0] {
    SESS_IDLE      = 3'd0,
    SESS_ISOLATE   = 3'd1,
    SESS_RUN       = 3'd2,
    SESS_DRAIN     = 3'd3,
    SESS_RESTORE   = 3'd4,
    SESS_ENDED     = 3'd5,
    SESS_WAIT_GO   = 3'd6
  } sess_state_e;

  // Status word carried by STATUS and read at EP_STATUS
  typedef struct packed {
    logic [TagW-1:0] tag;
    sess_state_e     state;
    verdict_e        verdict;
    logic            in_function;
    logic            fail_overflow;
    logic [3:0]      fail_count;
    logic [3:0]      windows_failed_low;
    logic [3:0]      goldens_used_low;
    logic [3:0]      seeds_used_low;
  } status_word_t;

  // ==========================================================================
  // Session configuration
  // ==========================================================================

  typedef struct packed {
    logic [PatternW-1:0]  pattern_count;
    logic [WindowW-1:0]   window_len;
    logic [ChainLenW-1:0] chain_len_m1;
    logic [DividerW-1:0]  divider_m1;
    logic [SettleW-1:0]   settle;
    logic                 window_reset;
    logic [ReseedW-1:0]   reseed_interval;
    logic                 launch_shift;
    logic                 chain_capture;
  } session_cfg_t;

  typedef struct packed {
    logic [PrpgW-1:0]     prpg_seed;
    logic [MaskPrpgW-1:0] mask_seed;
  } seed_entry_t;

  typedef struct packed {
    logic [WindowW-1:0]  window_index;
    logic [PatternW-1:0] last_pattern;
    logic [MisrW-1:0]    signature;
  } fail_entry_t;

  // ==========================================================================
  // Memory BIST and repair chain
  // ==========================================================================

  localparam int unsigned NumMemories = 8;
  localparam int unsigned MemIdxW = 3;
  localparam int unsigned MemAddrW = 16;
  localparam int unsigned MemDataW = 64;
  localparam int unsigned MemWidthW = 6;  // width - 1
  localparam int unsigned ColBitsW = 2;
  localparam int unsigned ReadLatW = 2;  // latency - 1
  localparam int unsigned ReadLatMax = 4;
  localparam int unsigned NumBackgrounds = 4;
  localparam int unsigned BgIdxW = 2;
  localparam int unsigned MaxElements = 8;
  localparam int unsigned ElemIdxW = 3;
  localparam int unsigned MaxElemOps = 6;
  localparam int unsigned OpIdxW = 3;
  localparam int unsigned MemFailFifoDepth = 8;
  localparam int unsigned MemFailReadsW = 24;
  localparam int unsigned RepairLenMax = 512;
  localparam int unsigned RepairLenW = 9;  // length - 1
  localparam int unsigned SetupWords = 16;
  localparam int unsigned ImageWords = RepairLenMax / 32;

  typedef enum logic [1:0] {
    KIND_LOGIC  = 2'd0,
    KIND_MEMORY = 2'd1,
    KIND_REPAIR = 2'd2
  } sess_kind_e;

  typedef enum logic [BgIdxW-1:0] {
    BG_SOLID      = 2'd0,
    BG_CHECKER    = 2'd1,
    BG_ROW_STRIPE = 2'd2,
    BG_COL_STRIPE = 2'd3
  } background_e;

  // Setup block words 0 to 7
  typedef struct packed {
    logic [1:0]           reserved2;
    logic [ReadLatW-1:0]  read_latency_m1;
    logic [1:0]           reserved1;
    logic [ColBitsW-1:0]  col_bits;
    logic [1:0]           reserved0;
    logic [MemWidthW-1:0] width_m1;
    logic [MemAddrW-1:0]  words_m1;
  } mem_cfg_t;

  typedef struct packed {
    logic write;
    logic invert;
  } march_op_t;

  typedef struct packed {
    logic                             down;
    logic [2:0]                       op_count_m1;
    march_op_t [MaxElemOps-1:0]       ops;
  } march_elem_t;

  // Sixteen words, word 0 in bits 31:0
  typedef struct packed {
    logic [2:0][RingW-1:0]            reserved1;
    logic [RingW-ElemIdxW-1:0]        reserved0;
    logic [ElemIdxW-1:0]              elem_count_m1;
    march_elem_t [MaxElements-1:0]    elements;
    mem_cfg_t [NumMemories-1:0]       mems;
  } mem_setup_t;

  typedef struct packed {
    logic [MemIdxW-1:0]  memory;
    background_e         background;
    logic [ElemIdxW-1:0] element;
    logic [OpIdxW-1:0]   operation;
    logic [MemAddrW-1:0] address;
    logic [MemDataW-1:0] fail_bits;
  } mem_fail_entry_t;

  // ==========================================================================
  // Endpoint register map (word addresses)
  // ==========================================================================

  localparam logic [RegAddrW-1:0] EpId = 11'h000;
  localparam logic [RegAddrW-1:0] EpCfg0 = 11'h001;
  localparam logic [RegAddrW-1:0] EpCfg1 = 11'h002;
  localparam logic [RegAddrW-1:0] EpCfg2 = 11'h003;
  localparam logic [RegAddrW-1:0] EpMaskBase = 11'h010;
  localparam logic [RegAddrW-1:0] EpSeedLo = 11'h020;
  localparam logic [RegAddrW-1:0] EpSeedHi = 11'h021;
  localparam logic [RegAddrW-1:0] EpSeedPush = 11'h022;
  localparam logic [RegAddrW-1:0] EpGoldenLo = 11'h023;
  localparam logic [RegAddrW-1:0] EpGoldenPush = 11'h024;
  localparam logic [RegAddrW-1:0] EpCtrl = 11'h030;
  localparam logic [RegAddrW-1:0] EpStatus = 11'h031;
  localparam logic [RegAddrW-1:0] EpCounts0 = 11'h032;
  localparam logic [RegAddrW-1:0] EpCounts1 = 11'h033;
  localparam logic [RegAddrW-1:0] EpFailRemove = 11'h034;
  localparam logic [RegAddrW-1:0] EpBuffers = 11'h035;
  localparam logic [RegAddrW-1:0] EpGo = 11'h036;
  localparam logic [RegAddrW-1:0] EpFailHead = 11'h038;
  localparam logic [RegAddrW-1:0] EpSignature = 11'h03C;
  localparam logic [RegAddrW-1:0] EpMemSetupBase = 11'h040;
  localparam logic [RegAddrW-1:0] EpRepairImageBase = 11'h050;
  localparam logic [RegAddrW-1:0] EpRepairLen = 11'h060;
  localparam logic [RegAddrW-1:0] EpMemResult = 11'h061;
  localparam logic [RegAddrW-1:0] EpRepairResult = 11'h062;
  localparam logic [RegAddrW-1:0] EpChainBase = 11'h070;

  // EP_CFG0 and EP_CFG1 fields
  typedef struct packed {
    logic [ReseedW-1:0]   reseed_interval;
    logic                 chain_capture;
    logic                 launch_shift;
    logic                 window_reset;
    logic [SettleW-1:0]   settle;
    logic [DividerW-1:0]  divider_m1;
    logic [ChainLenW-1:0] chain_len_m1;
    logic [7:0]           reserved0;
  } ep_cfg0_t;

  typedef struct packed {
    logic [WindowW-1:0]  window_len;
    logic [PatternW-1:0] pattern_count;
  } ep_cfg1_t;

  typedef struct packed {
    logic [15:0]         reserved;
    logic [TimeoutW-1:0] handshake_timeout;
  } ep_cfg2_t;

  typedef struct packed {
    logic [3:0]               reserved1;
    logic [NumBackgrounds-1:0] bg_enable;
    logic [NumMemories-1:0]   mem_enable;
    logic [TagW-1:0]          tag;
    logic [4:0]               reserved0;
    sess_kind_e               kind;
    logic                     start;
  } ep_ctrl_t;

  // ==========================================================================
  // Scheduler to host request channels
  // ==========================================================================

  localparam int unsigned NumChannels = NumDomains + 2;
  localparam int unsigned ExtChannel = NumDomains;
  localparam int unsigned GroupChannel = NumDomains + 1;

  // First beat of every request; payload beats follow for WRITE. On the
  // group channel dst holds the member mask.
  typedef struct packed {
    logic [NodeW-1:0]    dst;
    pkt_op_e             op;
    logic [7:0]          reserved;
    logic [LenW-1:0]     len;
    logic [RegAddrW-1:0] addr;
  } chan_cmd_t;

  typedef struct packed {
    pkt_op_e                          op;
    logic                             link_error;
    resp_code_e                       code;
    logic [MaxReadLen-1:0][RingW-1:0] rdata;
  } chan_cpl_t;

  typedef struct packed {
    logic [3:0]          attempt_limit;
    logic [TimeoutW-1:0] response_timeout;
    logic                inject_arm;
    pkt_op_e             inject_op;
    logic [NodeW-1:0]    inject_dst;
  } host_cfg_t;

  // ==========================================================================
  // Test program descriptor (64 bytes, eight 64-bit words)
  // ==========================================================================

  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned SeedEntryBytes = 16;
  localparam int unsigned GoldenEntryBytes = 8;
  localparam int unsigned MaskBytes = 64;
  localparam int unsigned SetupBytes = 64;
  localparam int unsigned ChainEntryBytes = 64;

  typedef enum logic [1:0] {
    DESC_LOGIC  = 2'd0,
    DESC_MEMORY = 2'd1
  } desc_kind_e;

  typedef struct packed {
    logic [3:0]           reserved1;
    logic [NumDomains-1:0] members;
    logic [ReseedW-1:0]   reseed_interval;
    logic                 chain_capture;
    logic                 launch_shift;
    logic                 window_reset;
    logic [SettleW-1:0]   settle;
    logic [DividerW-1:0]  divider_m1;
    logic [ChainLenW-1:0] chain_len_m1;
    logic [PatternW-1:0]  pattern_count;
    logic [WeightW-1:0]   weight;
    logic                 last;
    logic [2:0]           reserved2;
    desc_kind_e           kind;
    logic [DomIdxW-1:0]   domain;
  } desc_word0_t;

  // MEMORY descriptor bytes 0 to 7; the setup block address sits in bytes 16 to 19
  typedef struct packed {
    logic [3:0]                reserved3;
    logic [NumDomains-1:0]     members;
    logic [23:0]               reserved1;
    logic [3:0]                reserved0;
    logic [NumBackgrounds-1:0] bg_enable;
    logic [NumMemories-1:0]    mem_enable;
    logic [WeightW-1:0]        weight;
    logic                      last;
    logic [2:0]                reserved2;
    desc_kind_e                kind;
    logic [DomIdxW-1:0]        domain;
  } desc_mem_word0_t;

  // ==========================================================================
  // Repair table entry (128 bytes per domain)
  // ==========================================================================

  localparam int unsigned RepairEntryBytes = 128;
  localparam int unsigned RepairImageOffset = 64;
  localparam int unsigned RepairLenFieldW = 10;
  localparam logic [31:0] Crc32Poly = 32'hEDB88320;  // reflected 0x04C11DB7
  localparam logic [31:0] Crc32Init = 32'hFFFFFFFF;

endpackage
// verilator lint_on UNUSEDPARAM
