// ============================================================================
// jlb_snet_pkg.sv
// Types shared by the ring host sub-modules
// ============================================================================

package jlb_snet_pkg;

  import jlb_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilator lint_off UNUSEDPARAM
  // Unused when the node is linted alone from the same file list
  localparam int unsigned ChanW = 3;
  localparam int unsigned SlotW = 2;
  localparam int unsigned WinCountW = 3;
  localparam int unsigned ReplayPtrW = 5;
  localparam int unsigned ReplayCountW = 6;
  localparam int unsigned AttemptW = 4;

  // The four destination windows and the group window
  localparam int unsigned NumDest = NumDomains + 1;
  localparam int unsigned DestW = 3;
  localparam int unsigned GroupDest = NumDomains;
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Builder to window
  // ==========================================================================

  typedef struct packed {
    pkt_op_e               op;
    logic [LenW-1:0]       len;
    logic [RegAddrW-1:0]   addr;
    logic [ChanW-1:0]      chan;
    logic [NumDomains-1:0] mask;
    logic                  discard;
  } win_alloc_t;

  typedef struct packed {
    pkt_op_e               op;
    logic [SeqW-1:0]       seq;
    logic [LenW-1:0]       len;
    logic [RegAddrW-1:0]   addr;
    logic [ReplayPtrW-1:0] ptr;
    logic [NumDomains-1:0] mask;
  } win_resend_t;

  // ==========================================================================
  // Parser to window
  // ==========================================================================

  typedef struct packed {
    pkt_op_e                          op;
    logic [DomIdxW-1:0]               src;
    logic [SeqW-1:0]                  seq;
    logic [SeqW-1:0]                  gack;
    resp_code_e                       code;
    logic [MaxReadLen-1:0][RingW-1:0] rdata;
  } host_rsp_t;

endpackage
