// =============================================================================
// tb_ring_pkg.sv
// Ring testbench types and packet functions
// =============================================================================

package tb_ring_pkg;
  import jlb_pkg::*;

  // ===========================================================================
  // Dimensions
  // ===========================================================================

  localparam int unsigned NumLinks = NumDomains + 1;
  localparam int unsigned NumStreams = NumLinks + 1;  // the links plus the raw host output
  localparam int unsigned HostStream = NumLinks;
  localparam int unsigned ReturnLink = NumLinks - 1;
  localparam int unsigned RegWords = 1 << RegAddrW;
  localparam logic [RegAddrW-1:0] RefusedBase = 11'h7C0;

  // ===========================================================================
  // Fault injector control
  // ===========================================================================

  localparam logic [1:0] PlaceAny = 2'd0;
  localparam logic [1:0] PlaceHeader = 2'd1;
  localparam logic [1:0] PlacePayload = 2'd2;
  localparam logic [1:0] PlaceTrailer = 2'd3;

  localparam logic [15:0] OpMaskRequests = 16'h000E;  // WRITE, READ, SYNC
  localparam logic [15:0] OpMaskResponses = 16'h0700;  // STATUS, NACK, RDATA
  localparam logic [15:0] OpMaskAll = OpMaskRequests | OpMaskResponses;

  typedef struct packed {
    logic        enable;
    logic        always_hit;
    logic [15:0] rate;        // packets hit per 65536 that match
    logic [15:0] op_mask;     // bit per opcode
    logic [15:0] node_mask;   // bit per dst of a request or src of a response
    logic [1:0]  place;
    logic        fixed_bit;   // flip bit_index instead of a random bit
    logic [4:0]  bit_index;   // 30 in a header moves dst 0..3 to 4..7 and 15 to 11
    logic [4:0]  len_match;   // only packets of this len field, 0 for any
  } fault_cfg_t;

  localparam fault_cfg_t FaultOff = '0;

  // ===========================================================================
  // Request records
  // ===========================================================================

  typedef struct {
    int                               chan;
    int                               dst;
    pkt_op_e                          op;
    int                               len;
    int                               addr;
    logic [NodeW-1:0]                 cmd_dst;
    logic [MaxPayload-1:0][RingW-1:0] data;
    longint                           t_present;
    longint                           t_accept;
    longint                           t_taken;        // last beat accepted
    longint                           t_done;
    longint                           fail_deadline;
    bit                               accepted;
    bit                               done;
    bit                               link_error;
    bit                               may_fail;
    bit                               must_fail;      // never applied, completes with link_error
    bit                               must_error;     // completes with link_error
    bit                               abandoned;
    bit                               flagged;
    int                               applied;
    int                               order;
    int                               sends;
    logic [SeqW-1:0]                  seq;
    bit                               acknowledged;
    resp_code_e                       status_code;    // most severe code of its STATUS group
  } req_t;

  typedef struct {
    longint                           exec_time;
    int                               addr;
    int                               len;
    int                               applied_before;  // order of the last WRITE applied
    logic [MaxReadLen-1:0][RingW-1:0] data;
  } read_exec_t;

  typedef struct {
    pkt_hdr_t    hdr;
    int          words;
    logic [31:0] payload0;
    logic [31:0] trailer;
    bit          crc_ok;
  } packet_t;

  // ===========================================================================
  // Packet functions
  // ===========================================================================

  function automatic bit is_request(logic [3:0] op);
    return op == OP_WRITE || op == OP_READ || op == OP_SYNC;
  endfunction

  function automatic int packet_words(pkt_hdr_t hdr);
    if (hdr.op == OP_READ) return 2;
    return int'(hdr.len) + 2;
  endfunction

  // Payload words carry the request number so that an applied word names its request
  function automatic logic [RingW-1:0] payload_word(int id, int index, logic [7:0] noise);
    return {id[19:0], index[3:0], noise};
  endfunction

  function automatic int payload_id(logic [RingW-1:0] word);
    return int'(word[31:12]);
  endfunction

  function automatic int payload_index(logic [RingW-1:0] word);
    return int'(word[11:8]);
  endfunction

  function automatic string op_name(logic [3:0] op);
    case (op)
      OP_WRITE:  return "WRITE";
      OP_READ:   return "READ";
      OP_SYNC:   return "SYNC";
      OP_STATUS: return "STATUS";
      OP_NACK:   return "NACK";
      OP_RDATA:  return "RDATA";
      default:   return $sformatf("op%0h", op);
    endcase
  endfunction

endpackage
