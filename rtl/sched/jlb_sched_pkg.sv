// ============================================================================
// jlb_sched_pkg.sv
// Scheduler and register block shared types
// ============================================================================

// Every unit that imports the package uses only some of its constants
// verilator lint_off UNUSEDPARAM
package jlb_sched_pkg;

  import jlb_pkg::*;

  // ==========================================================================
  // Triggers and program results
  // ==========================================================================

  localparam int unsigned NumTriggers = 4;
  localparam int unsigned TimerW = 24;
  localparam int unsigned TimerPrescaleW = 10;

  typedef enum logic [1:0] {
    TRIG_SW      = 2'd0,
    TRIG_KEY_ON  = 2'd1,
    TRIG_KEY_OFF = 2'd2,
    TRIG_TIMER   = 2'd3
  } trigger_e;

  typedef enum logic [2:0] {
    PROG_NONE       = 3'd0,
    PROG_PASS       = 3'd1,
    PROG_FAIL       = 3'd2,
    PROG_ABORTED    = 3'd3,
    PROG_DESC_ERROR = 3'd4
  } prog_result_e;

  // ==========================================================================
  // Register block to scheduler
  // ==========================================================================

  typedef struct packed {
    logic [NumTriggers-1:0]               trigger_enable;
    logic [NumTriggers-1:0][AxiAddrW-1:0] program_base;
    logic [BudgetW-1:0]                   budget;
    logic [TimerW-1:0]                    timer_period;
    logic [TimeoutW-1:0]                  handshake_timeout;
    logic [TimeoutW-1:0]                  status_timeout;
    logic [AxiAddrW-1:0]                  repair_base;
    logic [NumDomains-1:0]                repair_auto_enable;
    logic [WeightW-1:0]                   repair_weight;
  } sched_cfg_t;

  // ==========================================================================
  // Scheduler to register block
  // ==========================================================================

  typedef struct packed {
    logic     busy;
    logic     aborting;
    logic     fetch_ready;
    trigger_e trigger;
  } sched_state_t;

  // A memory entry carries the address in window_index, the memory, background,
  // element and operation in last_pattern and the failing bits in signature
  typedef struct packed {
    logic [DomIdxW-1:0] domain;
    logic               kind;
    logic               chain;
    fail_entry_t        entry;
  } fail_log_entry_t;

  // ==========================================================================
  // Session context requests
  // ==========================================================================

  typedef enum logic [3:0] {
    PKT_CFG         = 4'd0,
    PKT_MASK        = 4'd1,
    PKT_SEED        = 4'd2,
    PKT_SEED_GOLDEN = 4'd3,
    PKT_GOLDEN      = 4'd4,
    PKT_START       = 4'd5,
    PKT_FAIL_READ   = 4'd6,
    PKT_FAIL_REMOVE = 4'd7,
    PKT_POLL        = 4'd8,
    PKT_CFG2        = 4'd9,
    PKT_SETUP       = 4'd10,
    PKT_IMAGE       = 4'd11,
    PKT_LEN         = 4'd12,
    PKT_GO          = 4'd13,
    PKT_CHAIN_READ  = 4'd14
  } pkt_kind_e;

  // ==========================================================================
  // Fail drain and fetch queue
  // ==========================================================================

  // Chain table request of a fail drain, and the steering of the table beats
  // and the chain register words into the vector held in the mask buffer
  typedef struct packed {
    logic                want;
    logic [AxiAddrW-1:0] addr;
    logic                clear;
    logic                open;
    logic [2:0]          beat_index;
    logic                rdata_take;
    logic [1:0]          rdata_index;
  } chain_control_t;

  typedef struct packed {
    logic grant_p;
    logic beat;
    logic error;
  } chain_status_t;

  // ==========================================================================
  // Group session state for the register block
  // ==========================================================================

  typedef enum logic [2:0] {
    GROUP_IDLE    = 3'd0,
    GROUP_SETUP   = 3'd1,
    GROUP_GO_WAIT = 3'd2,
    GROUP_RUN     = 3'd3,
    GROUP_ABORT   = 3'd4
  } group_state_e;

  typedef struct packed {
    logic                  active;
    group_state_e          state;
    logic [NumDomains-1:0] members;
    logic [NumDomains-1:0] in_group;
    logic [TagW-1:0]       tag;
  } group_status_t;

  // ==========================================================================
  // Descriptor as held in the queue
  // ==========================================================================

  typedef struct packed {
    desc_word0_t         word0;
    logic [WindowW-1:0]  window_len;
    logic [AxiAddrW-1:0] seed_addr;
    logic [AxiAddrW-1:0] golden_addr;
    logic [AxiAddrW-1:0] mask_addr;
    logic [AxiAddrW-1:0] chain_addr;
  } desc_t;

  // ==========================================================================
  // Fetch requests
  // ==========================================================================

  localparam int unsigned NumRequesters = NumDomains + 1;
  localparam int unsigned DescRequester = NumDomains;
  localparam int unsigned RequesterW = 3;
  localparam int unsigned BeatsW = 4;
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned DescBeats = DescBytes / (AxiDataW / 8);
  localparam int unsigned MaskBeats = MaskBytes / (AxiDataW / 8);

  typedef enum logic [2:0] {
    FETCH_DESC   = 3'd0,
    FETCH_SEED   = 3'd1,
    FETCH_GOLDEN = 3'd2,
    FETCH_MASK   = 3'd3,
    FETCH_CHAIN  = 3'd4
  } fetch_kind_e;

  typedef struct packed {
    fetch_kind_e         kind;
    logic [AxiAddrW-1:0] addr;
    logic [BeatsW-1:0]   beats_m1;
  } fetch_req_t;

  typedef struct packed {
    logic [RequesterW-1:0] requester;
    fetch_kind_e           kind;
    logic                  error;
    logic                  last;
    logic [AxiDataW-1:0]   data;
  } fetch_beat_t;

endpackage
// verilator lint_on UNUSEDPARAM
