// ============================================================================
// jlb_sched_ctx_fetch.sv
// Session table fetch and seed, golden and mask queues
// ============================================================================

module jlb_sched_ctx_fetch
  import jlb_pkg::*;
  import jlb_sched_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         admit_queue_start_p,
    input  desc_t                                        admit_queue_desc,
    input  logic                                         ctx_queue_active,
    input  logic        [       PatternW-1:0]            ctx_queue_pattern_count,
    input  logic        [        ReseedW-1:0]            ctx_queue_reseed_interval,
    input  logic        [        WindowW-1:0]            ctx_queue_window_len,
    input  logic        [       AxiAddrW-1:0]            ctx_queue_mask_addr,
    input  logic                                         ctx_queue_repair,
    input  logic                                         ctx_queue_seed_pop,
    input  logic                                         ctx_queue_golden_pop,
    input  chain_control_t                               drain_queue_chain,
    output chain_status_t                                queue_drain_chain,
    input  logic        [     MaxReadLen-1:0][RingW-1:0] host_queue_chain_rdata,
    output logic                                         queue_fetch_req_valid,
    output fetch_req_t                                   queue_fetch_req,
    input  logic                                         fetch_queue_grant_p,
    input  logic                                         fetch_queue_beat_valid,
    input  fetch_beat_t                                  fetch_queue_beat,
    output logic        [                3:0]            queue_ctx_seed_count,
    output seed_entry_t                                  queue_ctx_seed_head,
    output logic        [                3:0]            queue_ctx_golden_count,
    output logic        [          MisrW-1:0]            queue_ctx_golden_head,
    output logic                                         queue_ctx_mask_ready,
    output logic        [StaticMaskWords-1:0][RingW-1:0] queue_ctx_mask_words,
    output logic                                         queue_ctx_seeds_all_sent,
    output logic                                         queue_ctx_goldens_all_sent,
    output logic                                         queue_ctx_bursts_idle,
    output logic                                         queue_ctx_entry_checked,
    output logic                                         queue_ctx_entry_ok,
    output logic        [     RepairLenW-1:0]            queue_ctx_entry_len_m1
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam int unsigned QueueCountW = 4;
  localparam int unsigned RefillEntries = 4;
  localparam int unsigned CursorW = PatternW + 1;
  localparam int unsigned BurstCountW = 5;
  localparam int unsigned EntryBeats = RepairEntryBytes / (AxiDataW / 8);
  localparam int unsigned BlockCountW = 5;
  localparam int unsigned ChainBeats = ChainEntryBytes / (AxiDataW / 8);

  // ==========================================================================
  // Fetch planning
  // ==========================================================================

  // The count of table entries is found without a divider: a cursor walks
  // the pattern numbers one reseed interval (or window) per cycle and stops
  // at the pattern count, at most RefillEntries ahead of the requests.
  logic [    CursorW-1:0] seed_cursor_q;
  logic [            2:0] seed_ahead_q;
  logic [   AxiAddrW-1:0] seed_addr_q;
  logic [QueueCountW-1:0] seed_inflight_q;
  logic                   seed_plan_done;
  logic                   seed_plan_step;
  logic [    CursorW-1:0] golden_cursor_q;
  logic [            2:0] golden_ahead_q;
  logic [   AxiAddrW-1:0] golden_addr_q;
  logic [QueueCountW-1:0] golden_inflight_q;
  logic                   golden_plan_done;
  logic                   golden_plan_step;
  logic                   mask_requested_q;
  logic [BurstCountW-1:0] bursts_inflight_q;

  logic [QueueCountW-1:0] seed_count_q;
  logic [QueueCountW-1:0] golden_count_q;

  assign seed_plan_done = (seed_cursor_q >= CursorW'(ctx_queue_pattern_count));
  assign golden_plan_done = (golden_cursor_q >= CursorW'(ctx_queue_pattern_count));
  assign seed_plan_step = ctx_queue_active && !seed_plan_done && (seed_ahead_q != 3'(RefillEntries));
  assign golden_plan_step = ctx_queue_active && !golden_plan_done &&
                            (golden_ahead_q != 3'(RefillEntries));

  // Request sizes, cut at the 4 KB boundary
  logic [8:0] seed_to_boundary;
  logic [9:0] golden_to_boundary;
  logic [2:0] seed_req_entries;
  logic [2:0] golden_req_entries;
  logic       seed_space_ok;
  logic       golden_space_ok;
  logic       seed_req_want;
  logic       golden_req_want;
  logic       mask_req_want;

  assign seed_to_boundary = 9'd256 - {1'b0, seed_addr_q[11:4]};
  assign golden_to_boundary = 10'd512 - {1'b0, golden_addr_q[11:3]};
  assign seed_req_entries   = (seed_to_boundary < 9'(seed_ahead_q)) ?
                              seed_to_boundary[2:0] : seed_ahead_q;
  assign golden_req_entries = (golden_to_boundary < 10'(golden_ahead_q)) ?
                              golden_to_boundary[2:0] : golden_ahead_q;
  assign seed_space_ok      = ({1'b0, seed_count_q} + {1'b0, seed_inflight_q}) <=
                              5'(QueueDepth - RefillEntries);
  assign golden_space_ok    = ({1'b0, golden_count_q} + {1'b0, golden_inflight_q}) <=
                              5'(QueueDepth - RefillEntries);

  assign mask_req_want = ctx_queue_active && !mask_requested_q;
  assign seed_req_want   = ctx_queue_active && mask_requested_q && seed_space_ok &&
                           (seed_ahead_q != '0) &&
                           (seed_plan_done || (seed_ahead_q == 3'(RefillEntries)));
  assign golden_req_want = ctx_queue_active && mask_requested_q && golden_space_ok &&
                           (golden_ahead_q != '0) &&
                           (golden_plan_done || (golden_ahead_q == 3'(RefillEntries)));

  // The request is registered to keep the arbiter path short. After a grant
  // it is withdrawn for one cycle, so the next one sees the updated counts.
  fetch_req_t       request;
  logic             table_want;
  logic             request_want;
  logic             request_keep;
  logic       [2:0] request_entries;
  logic       [2:0] req_entries_q;

  assign table_want   = mask_req_want || seed_req_want || golden_req_want;
  assign request_want = table_want || drain_queue_chain.want;

  always_comb begin
    request         = '0;
    request_entries = golden_req_entries;
    if (mask_req_want) begin
      request.kind     = FETCH_MASK;
      request.addr     = {ctx_queue_mask_addr[AxiAddrW-1:6], 6'b0};
      request.beats_m1 = ctx_queue_repair ? BeatsW'(EntryBeats - 1) : BeatsW'(MaskBeats - 1);
    end else if (seed_req_want) begin
      request.kind     = FETCH_SEED;
      request.addr     = seed_addr_q;
      request.beats_m1 = BeatsW'({seed_req_entries - 3'd1, 1'b1});
      request_entries  = seed_req_entries;
    end else if (golden_req_want) begin
      request.kind     = FETCH_GOLDEN;
      request.addr     = golden_addr_q;
      request.beats_m1 = BeatsW'(golden_req_entries) - BeatsW'(1);
    end else begin
      request.kind     = FETCH_CHAIN;
      request.addr     = drain_queue_chain.addr;
      request.beats_m1 = BeatsW'(ChainBeats - 1);
    end
  end

  // A chain table request is withdrawn for a table request of the session,
  // which keeps the priority of seeds and goldens, and when its drain stops.
  // It is also served in member mode and after ENDED.
  assign request_keep = (queue_fetch_req.kind == FETCH_CHAIN) ?
                        (drain_queue_chain.want && !table_want) : ctx_queue_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_fetch_req_valid <= 1'b0;
    end else if (admit_queue_start_p || fetch_queue_grant_p ||
                 (queue_fetch_req_valid && !request_keep)) begin
      queue_fetch_req_valid <= 1'b0;
    end else if (!queue_fetch_req_valid) begin
      queue_fetch_req_valid <= request_want;
    end
  end

  always_ff @(posedge clk) begin
    if (!queue_fetch_req_valid) begin
      queue_fetch_req <= request;
      req_entries_q   <= request_entries;
    end
  end

  logic seed_granted;
  logic golden_granted;
  logic mask_granted;

  assign mask_granted   = fetch_queue_grant_p && (queue_fetch_req.kind == FETCH_MASK);
  assign seed_granted   = fetch_queue_grant_p && (queue_fetch_req.kind == FETCH_SEED);
  assign golden_granted = fetch_queue_grant_p && (queue_fetch_req.kind == FETCH_GOLDEN);

  assign queue_drain_chain.grant_p = fetch_queue_grant_p && (queue_fetch_req.kind == FETCH_CHAIN);

  // Beat arrival
  logic beat_take;
  logic seed_beat;
  logic golden_beat;
  logic mask_beat;
  logic seed_half_q;
  logic seed_entry_done;

  assign beat_take       = fetch_queue_beat_valid && ctx_queue_active;
  assign seed_beat       = beat_take && (fetch_queue_beat.kind == FETCH_SEED);
  assign golden_beat     = beat_take && (fetch_queue_beat.kind == FETCH_GOLDEN);
  assign mask_beat       = beat_take && (fetch_queue_beat.kind == FETCH_MASK);
  assign seed_entry_done = seed_beat && seed_half_q;

  // Chain table beats are taken in every state
  assign queue_drain_chain.beat  = fetch_queue_beat_valid && (fetch_queue_beat.kind == FETCH_CHAIN);
  assign queue_drain_chain.error = fetch_queue_beat.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_cursor_q     <= '0;
      seed_ahead_q      <= '0;
      seed_addr_q       <= '0;
      seed_inflight_q   <= '0;
      golden_cursor_q   <= '0;
      golden_ahead_q    <= '0;
      golden_addr_q     <= '0;
      golden_inflight_q <= '0;
      mask_requested_q  <= 1'b0;
    end else if (admit_queue_start_p) begin
      seed_cursor_q     <= '0;
      seed_ahead_q      <= '0;
      seed_addr_q       <= {admit_queue_desc.seed_addr[AxiAddrW-1:4], 4'b0};
      seed_inflight_q   <= '0;
      golden_cursor_q   <= '0;
      golden_ahead_q    <= '0;
      golden_addr_q     <= {admit_queue_desc.golden_addr[AxiAddrW-1:3], 3'b0};
      golden_inflight_q <= '0;
      mask_requested_q  <= 1'b0;
    end else begin
      if (mask_granted) mask_requested_q <= 1'b1;

      if (seed_plan_step) seed_cursor_q <= seed_cursor_q + CursorW'(ctx_queue_reseed_interval);
      seed_ahead_q <= seed_ahead_q + 3'(seed_plan_step) - (seed_granted ? req_entries_q : 3'd0);
      if (seed_granted) seed_addr_q <= seed_addr_q + AxiAddrW'({req_entries_q, 4'b0});
      seed_inflight_q <= seed_inflight_q + (seed_granted ? QueueCountW'(req_entries_q) : '0) -
                         QueueCountW'(seed_entry_done);

      if (golden_plan_step) golden_cursor_q <= golden_cursor_q + CursorW'(ctx_queue_window_len);
      golden_ahead_q <= golden_ahead_q + 3'(golden_plan_step) -
                        (golden_granted ? req_entries_q : 3'd0);
      if (golden_granted) golden_addr_q <= golden_addr_q + AxiAddrW'({req_entries_q, 3'b0});
      golden_inflight_q <= golden_inflight_q +
                           (golden_granted ? QueueCountW'(req_entries_q) : '0) -
                           QueueCountW'(golden_beat);
    end
  end

  // Bursts still to return, counted in every state so a later session never
  // takes data that was meant for an ended one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_inflight_q <= '0;
    end else begin
      bursts_inflight_q <= bursts_inflight_q + BurstCountW'(fetch_queue_grant_p) -
                           BurstCountW'(fetch_queue_beat_valid && fetch_queue_beat.last);
    end
  end

  // ==========================================================================
  // Mask, setup block and repair image buffer
  // ==========================================================================

  // The static mask and the setup block fill the buffer from 8 beats. A repair
  // table entry takes 16 beats, of which beat 0 holds the length and the CRC
  // and beats 8 to 15 the image.
  logic [StaticMaskWords-1:0][RingW-1:0] mask_words_q;
  logic [        BlockCountW-1:0]        mask_beats_q;
  logic                                  mask_ready;
  logic                                  mask_take;
  logic                                  entry_header_beat;
  logic                                  entry_image_beat;

  assign mask_ready = ctx_queue_repair ? (mask_beats_q == BlockCountW'(EntryBeats)) :
                                         (mask_beats_q == BlockCountW'(MaskBeats));
  assign mask_take = mask_beat && !mask_ready;
  assign entry_header_beat = mask_take && ctx_queue_repair && (mask_beats_q == '0);
  assign entry_image_beat = mask_take && ctx_queue_repair && mask_beats_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_beats_q <= '0;
    else if (admit_queue_start_p) mask_beats_q <= '0;
    else if (mask_take) mask_beats_q <= mask_beats_q + 1'b1;
  end

  // Once its WRITE has been sent the buffer collects the failing-chain
  // vector of a fail drain. Each word takes the XOR of its chain table half
  // and its chain register word as they come, in either order or together.
  logic [StaticMaskWords-1:0] word_load;
  logic [StaticMaskWords-1:0] word_table;
  logic [StaticMaskWords-1:0] word_rdata;
  logic                       chain_beat_take;

  assign chain_beat_take = queue_drain_chain.beat && drain_queue_chain.open;

  always_comb begin
    for (int unsigned w = 0; w < StaticMaskWords; w++) begin
      word_load[w]  = mask_take && (!ctx_queue_repair || mask_beats_q[3]) &&
                      (mask_beats_q[2:0] == 3'(w / 2));
      word_table[w] = chain_beat_take && (drain_queue_chain.beat_index == 3'(w / 2));
      word_rdata[w] = drain_queue_chain.rdata_take &&
                      (drain_queue_chain.rdata_index == 2'(w / MaxReadLen));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < StaticMaskWords; w++) begin
      if (word_load[w]) begin
        mask_words_q[w] <= fetch_queue_beat.data[32*(w%2)+:32];
      end else if (drain_queue_chain.clear) begin
        mask_words_q[w] <= '0;
      end else if (word_table[w] || word_rdata[w]) begin
        mask_words_q[w] <= mask_words_q[w] ^
                           (word_table[w] ? fetch_queue_beat.data[32*(w%2)+:32] : '0) ^
                           (word_rdata[w] ? host_queue_chain_rdata[w%MaxReadLen] : '0);
      end
    end
  end

  // ==========================================================================
  // Repair entry check
  // ==========================================================================

  // Reflected CRC-32, bit 0 of byte 0 first
  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] next;
    next = crc;
    for (int unsigned i = 0; i < 32; i++) begin
      next = (next[0] ^ data[i]) ? ((next >> 1) ^ Crc32Poly) : (next >> 1);
    end
    return next;
  endfunction

  function automatic logic [31:0] crc32_beat(input logic [31:0] crc, input logic [63:0] data);
    return crc32_word(crc32_word(crc, data[31:0]), data[63:32]);
  endfunction

  // The CRC steps below are linear, so each is taken as a constant matrix and
  // built as balanced XOR trees rather than the bit-serial loop
  localparam int unsigned TermLow        = 0;  // low word of a beat
  localparam int unsigned TermWord       = 1;  // one word
  localparam int unsigned TermBeatShift  = 2;  // state over a zero beat
  localparam int unsigned TermImageShift = 3;  // state over 64 zero bytes

  function automatic logic [31:0][31:0] crc32_term_matrix(input int unsigned kind);
    logic [31:0][31:0] rows;
    logic [31:0]       column;
    logic [31:0]       unit;
    rows = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      unit = 32'(1) << i;
      case (kind)
        TermLow:       column = crc32_beat(32'b0, {32'b0, unit});
        TermWord:      column = crc32_word(32'b0, unit);
        TermBeatShift: column = crc32_beat(unit, 64'b0);
        default: begin
          column = unit;
          for (int unsigned n = 0; n < 8; n++) column = crc32_beat(column, 64'b0);
        end
      endcase
      for (int unsigned j = 0; j < 32; j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

  localparam logic [31:0][31:0] LowTerm    = crc32_term_matrix(TermLow);
  localparam logic [31:0][31:0] WordTerm   = crc32_term_matrix(TermWord);
  localparam logic [31:0][31:0] BeatShift  = crc32_term_matrix(TermBeatShift);
  localparam logic [31:0][31:0] ImageShift = crc32_term_matrix(TermImageShift);
  localparam logic [31:0]       HeaderInit = crc32_word(Crc32Init, 32'b0);

  function automatic logic [31:0] crc32_apply(input logic [31:0][31:0] rows,
                                              input logic [31:0] value);
    logic [31:0] result;
    for (int unsigned j = 0; j < 32; j++) result[j] = ^(value & rows[j]);
    return result;
  endfunction

  // The image beats are folded into an accumulator that is never cleared, so
  // its loop holds only the shift and the registered data terms of a beat. The
  // value it holds at the header beat is folded into the header term, which is
  // shifted over the image length once all beats are in.
  logic [31:0]           image_crc_q;
  logic [63:0]           image_beat_q;
  logic                  image_beat_valid_q;
  logic [31:0]           crc_low_q;
  logic [31:0]           crc_high_q;
  logic                  crc_data_valid_q;
  logic [31:0]           header_word_q;
  logic                  header_valid_q;
  logic [31:0]           header_crc_q;
  logic [31:0]           entry_crc_q;
  logic [31:0]           crc_stored_q;
  logic                  len_ok_q;
  logic [RepairLenW-1:0] len_m1_q;
  logic [ 4:0]           check_pipe_q;
  logic                  crc_match_q;
  logic [31:0]           header_shifted;

  assign header_shifted = crc32_apply(ImageShift, header_crc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_beat_valid_q <= 1'b0;
      crc_data_valid_q   <= 1'b0;
      check_pipe_q       <= '0;
      image_crc_q        <= '0;
    end else begin
      image_beat_valid_q <= entry_image_beat;
      crc_data_valid_q   <= image_beat_valid_q;
      if (admit_queue_start_p) begin
        check_pipe_q <= '0;
      end else begin
        check_pipe_q <= {check_pipe_q[4] || check_pipe_q[3], check_pipe_q[2:0],
                         entry_image_beat && (mask_beats_q == BlockCountW'(EntryBeats - 1))};
      end
      if (crc_data_valid_q) image_crc_q <= crc32_apply(BeatShift, image_crc_q) ^ crc_low_q ^ crc_high_q;
    end
  end

  // The header word is taken off the shared bus before its CRC term, which
  // is folded in the next cycle; no image beat falls between them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) header_valid_q <= 1'b0;
    else header_valid_q <= entry_header_beat;
  end

  always_ff @(posedge clk) begin
    if (entry_header_beat) header_word_q <= fetch_queue_beat.data[31:0];
    if (header_valid_q) header_crc_q <= HeaderInit ^ crc32_apply(WordTerm, header_word_q) ^ image_crc_q;
    if (entry_header_beat) begin
      crc_stored_q <= fetch_queue_beat.data[63:32];
      len_m1_q     <= RepairLenW'(fetch_queue_beat.data[RepairLenFieldW-1:0] - 1'b1);
      len_ok_q     <= (fetch_queue_beat.data[RepairLenFieldW-1:0] != '0) &&
                      (fetch_queue_beat.data[RepairLenFieldW-1:0] <=
                       RepairLenFieldW'(RepairLenMax));
    end
    // The beat is taken off the shared bus first, and its data term is split
    // by halves
    if (entry_image_beat) image_beat_q <= fetch_queue_beat.data;
    if (image_beat_valid_q) begin
      crc_low_q  <= crc32_apply(LowTerm, image_beat_q[31:0]);
      crc_high_q <= crc32_apply(WordTerm, image_beat_q[63:32]);
    end
    if (check_pipe_q[2]) entry_crc_q <= header_shifted ^ image_crc_q;
    if (check_pipe_q[3]) crc_match_q <= (~entry_crc_q == crc_stored_q);
  end

  assign queue_ctx_entry_checked = check_pipe_q[4];
  assign queue_ctx_entry_ok = crc_match_q && len_ok_q;
  assign queue_ctx_entry_len_m1 = len_m1_q;

  // ==========================================================================
  // Seed and golden queues
  // ==========================================================================

  seed_entry_t                 seed_mem_q      [QueueDepth];
  logic        [QueuePtrW-1:0] seed_wr_ptr_q;
  logic        [QueuePtrW-1:0] seed_rd_ptr_q;
  logic        [    PrpgW-1:0] seed_low_beat_q;
  seed_entry_t                 seed_head;
  logic        [    MisrW-1:0] golden_mem_q    [QueueDepth];
  logic        [QueuePtrW-1:0] golden_wr_ptr_q;
  logic        [QueuePtrW-1:0] golden_rd_ptr_q;
  logic        [    MisrW-1:0] golden_head;

  assign seed_head   = seed_mem_q[seed_rd_ptr_q];
  assign golden_head = golden_mem_q[golden_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (seed_beat && !seed_half_q) seed_low_beat_q <= fetch_queue_beat.data;
    if (seed_entry_done) begin
      seed_mem_q[seed_wr_ptr_q].prpg_seed <= seed_low_beat_q;
      seed_mem_q[seed_wr_ptr_q].mask_seed <= fetch_queue_beat.data[MaskPrpgW-1:0];
    end
    if (golden_beat) golden_mem_q[golden_wr_ptr_q] <= fetch_queue_beat.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_half_q     <= 1'b0;
      seed_wr_ptr_q   <= '0;
      seed_rd_ptr_q   <= '0;
      seed_count_q    <= '0;
      golden_wr_ptr_q <= '0;
      golden_rd_ptr_q <= '0;
      golden_count_q  <= '0;
    end else if (admit_queue_start_p) begin
      seed_half_q     <= 1'b0;
      seed_wr_ptr_q   <= '0;
      seed_rd_ptr_q   <= '0;
      seed_count_q    <= '0;
      golden_wr_ptr_q <= '0;
      golden_rd_ptr_q <= '0;
      golden_count_q  <= '0;
    end else begin
      if (seed_beat) seed_half_q <= !seed_half_q;
      if (seed_entry_done) seed_wr_ptr_q <= seed_wr_ptr_q + 1'b1;
      if (ctx_queue_seed_pop) seed_rd_ptr_q <= seed_rd_ptr_q + 1'b1;
      seed_count_q <= seed_count_q + QueueCountW'(seed_entry_done) - QueueCountW'(ctx_queue_seed_pop);
      if (golden_beat) golden_wr_ptr_q <= golden_wr_ptr_q + 1'b1;
      if (ctx_queue_golden_pop) golden_rd_ptr_q <= golden_rd_ptr_q + 1'b1;
      golden_count_q <= golden_count_q + QueueCountW'(golden_beat) - QueueCountW'(ctx_queue_golden_pop);
    end
  end

  // Every entry of a table has been fetched and handed on
  logic seeds_all_sent;
  logic goldens_all_sent;

  assign seeds_all_sent   = seed_plan_done && (seed_ahead_q == '0) &&
                            (seed_inflight_q == '0) && (seed_count_q == '0);
  assign goldens_all_sent = golden_plan_done && (golden_ahead_q == '0) &&
                            (golden_inflight_q == '0) && (golden_count_q == '0);

  assign queue_ctx_seed_count = seed_count_q;
  assign queue_ctx_seed_head = seed_head;
  assign queue_ctx_golden_count = golden_count_q;
  assign queue_ctx_golden_head = golden_head;
  assign queue_ctx_mask_ready = mask_ready;
  assign queue_ctx_mask_words = mask_words_q;
  assign queue_ctx_seeds_all_sent = seeds_all_sent;
  assign queue_ctx_goldens_all_sent = goldens_all_sent;
  assign queue_ctx_bursts_idle = (bursts_inflight_q == '0);

  // Table addresses are used only at the start of a session
  logic unused_inputs;
  assign unused_inputs = ^{admit_queue_desc.word0, admit_queue_desc.window_len,
                           admit_queue_desc.mask_addr, admit_queue_desc.chain_addr,
                           fetch_queue_beat.requester, ctx_queue_mask_addr[5:0]};

endmodule
