// ============================================================================
// jlb_tb_axi_mem.sv
// AXI4 read memory with latency, backpressure and checks
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_axi_mem #(
    parameter int unsigned MemWords   = 1 << 17,
    parameter int unsigned MaxRegions = 2048
) (
    input  logic        clk,
    input  logic        por_n,
    input  logic        rst_n,
    input  logic        axi_arvalid,
    output logic        axi_arready,
    input  logic [ 3:0] axi_arid,
    input  logic [31:0] axi_araddr,
    input  logic [ 7:0] axi_arlen,
    input  logic [ 2:0] axi_arsize,
    input  logic [ 1:0] axi_arburst,
    output logic        axi_rvalid,
    input  logic        axi_rready,
    output logic [ 3:0] axi_rid,
    output logic [63:0] axi_rdata,
    output logic [ 1:0] axi_rresp,
    output logic        axi_rlast,
    output logic        fuse_shadow_valid
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic        [63:0] mem                    [  MemWords];

  int unsigned        latency_min;
  int unsigned        latency_max;
  int unsigned        arready_percent;
  int unsigned        rvalid_percent;
  int unsigned        num_regions;
  logic        [31:0] region_low             [MaxRegions];
  logic        [31:0] region_high            [MaxRegions];
  string              region_label           [MaxRegions];
  logic        [31:0] slverr_low;
  logic        [31:0] slverr_high;
  bit                 slverr_enable;

  // Outstanding limit, one pause inside a burst, and bursts held at the head
  int unsigned        max_outstanding;
  int unsigned        pause_outstanding;
  int unsigned        pause_cycles;
  logic        [31:0] hold_low;
  logic        [31:0] hold_high;
  int unsigned        hold_cycles;
  logic        [31:0] release_low;
  logic        [31:0] release_high;
  bit                 hold_enable;

  // Bursts of the gate range wait at the head until the bench gives a
  // credit, then return one beat per cycle
  bit                 gate_enable;
  logic        [31:0] gate_low;
  logic        [31:0] gate_high;
  int unsigned        gate_credits;
  int unsigned        gate_bursts;
  longint             gate_done_cycle;
  bit                 gate_burst;

  // Fuse shadow: the repair table, filled by the fuse controller once
  // fuse_valid is set by the test. Before that it reads as zero.
  logic        [31:0] fuse_low;
  logic        [31:0] fuse_high;
  bit                 fuse_enable;
  bit                 fuse_valid;
  int unsigned        fuse_beats;
  int unsigned        fuse_early_beats;
  int unsigned        fuse_entry_beats      [4];

  int unsigned        errors;
  int unsigned        bursts;
  int unsigned        beats;
  int unsigned        reset_beats;
  int unsigned        bursts_done;
  int unsigned        error_beats;
  longint             first_error_cycle;

  // Beats owed at the last rst_n
  int unsigned        stale_beats;
  int unsigned        stale_total;
  longint             stale_reset_cycle;
  longint             stale_drained_cycle;
  longint             first_read_after_reset;
  int unsigned        rready_delay;

  // Beats accepted and not yet returned, and whether a rst_n has been seen
  // since the last read that found none owed
  int unsigned        owed_beats;
  bit                 draining;
  bit                 held_address;

  // Edges since the last assertion of rst_n, 1 at the first edge that sees it
  // low. The scheduler takes rst_n through a two-flop synchronizer, so an
  // address it shows at edge 1 or 2 is one of the old run.
  int unsigned        fall_edges;
  bit                 rst_low_q;
  bit                 late_address;
  bit                 shown_q;
  bit                 taken_q;

  // Pause and hold state
  bit                 paused;
  longint             pause_start;
  bit                 pause_done;
  int unsigned        held_bursts;
  bit                 released;
  longint             hold_until;

  typedef struct {
    logic [31:0] address;
    int unsigned length;
    longint      ready_cycle;
  } burst_t;

  burst_t      queue      [$];
  logic        rst_n_q;
  longint      cycle;
  burst_t      current;
  int unsigned beat_index;
  bit          busy;

  // Settings are written by the testbench at time zero. They have no
  // initial block of their own, which could run after those writes.

  task automatic add_region(input logic [31:0] low, input logic [31:0] high, input string label);
    region_low[num_regions]   = low;
    region_high[num_regions]  = high;
    region_label[num_regions] = label;
    num_regions++;
  endtask

  task automatic set_fuse_shadow(input logic [31:0] low, input logic [31:0] high);
    fuse_low    = low;
    fuse_high   = high;
    fuse_enable = 1'b1;
    add_region(low, high, "fuse_shadow");
  endtask

  function automatic bit in_fuse(input logic [31:0] address);
    return fuse_enable && address >= fuse_low && address <= fuse_high;
  endfunction

  assign fuse_shadow_valid = fuse_valid;

  function automatic bit in_hold(input logic [31:0] address);
    return hold_enable && address >= hold_low && address <= hold_high;
  endfunction

  function automatic bit in_gate(input logic [31:0] address);
    return gate_enable && address >= gate_low && address <= gate_high;
  endfunction

  // Gate bursts accepted and not yet started
  function automatic int unsigned gate_pending();
    int unsigned count;

    count = 0;
    foreach (queue[k]) if (in_gate(queue[k].address)) count++;
    return count;
  endfunction

  // A held burst is next and nothing else is being returned, so a credit
  // starts it at the next edge
  function automatic bit gate_ready();
    return !busy && queue.size() > 0 && in_gate(queue[0].address) && queue[0].ready_cycle < cycle;
  endfunction

  // Bursts of the held range that have not returned their last beat
  function automatic int unsigned held_pending();
    int unsigned count;

    count = (busy && in_hold(current.address)) ? 1 : 0;
    foreach (queue[k]) if (in_hold(queue[k].address)) count++;
    return count;
  endfunction

  function automatic bit inside_regions(input logic [31:0] address);
    for (int r = 0; r < num_regions; r++) begin
      if (address >= region_low[r] && address + 7 <= region_high[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) $error("axi memory: %s", reason);
  endtask

  // ==========================================================================
  // Address channel
  // ==========================================================================

  // The memory keeps running through rst_n, so bursts accepted before a
  // controller reset still return their beats afterwards.
  always @(posedge clk or negedge por_n) begin
    bit room;

    if (!por_n) begin
      axi_arready <= 1'b0;
      queue.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (!rst_n && !rst_low_q) fall_edges = 1;
      else if (fall_edges != 0 && fall_edges < 1000) fall_edges++;
      if (axi_arvalid && !(shown_q && !taken_q)) late_address = fall_edges == 2 || fall_edges == 3;

      if (axi_arvalid && axi_arready) begin
        burst_t burst;
        if (axi_arid != '0) fail($sformatf("ARID %0d", axi_arid));
        if (axi_arsize != 3'd3) fail($sformatf("ARSIZE %0d", axi_arsize));
        if (axi_arburst != 2'b01) fail($sformatf("ARBURST %0d", axi_arburst));
        if (axi_arlen > 8'd15) fail($sformatf("ARLEN %0d", axi_arlen));
        if ((axi_araddr & 32'hFFF) + (32'(axi_arlen) + 1) * 8 > 32'h1000)
          fail($sformatf("burst at 0x%08h, %0d beats, crosses 4 KB", axi_araddr, axi_arlen + 1));
        if (axi_araddr[2:0] != 3'b000) fail($sformatf("unaligned ARADDR 0x%08h", axi_araddr));
        burst.address = axi_araddr;
        burst.length = 32'(axi_arlen) + 1;
        burst.ready_cycle = cycle + longint'($urandom_range(latency_max, latency_min));
        queue.push_back(burst);
        bursts++;
        // The addresses shown at the assertion of rst_n and in the two edges
        // after it are the only ones accepted in reset, and every read after
        // the release waits for all beats owed before it
        if (held_address || late_address) begin
          held_address = 1'b0;
          late_address = 1'b0;
        end else if (rst_n && draining) begin
          if (owed_beats != 0)
            fail($sformatf(
                 "read of 0x%08h issued while %0d beats of bursts accepted before rst_n are owed",
                 axi_araddr,
                 owed_beats
                 ));
          draining = 1'b0;
        end
        owed_beats += burst.length;
        if (stale_reset_cycle != 0 && first_read_after_reset == 0) first_read_after_reset = cycle;
        if (hold_enable && axi_araddr >= release_low && axi_araddr <= release_high) begin
          if (held_pending() != 0 && !released)
            fail($sformatf(
                 "read of 0x%08h for the next session while %0d held bursts are outstanding",
                 axi_araddr,
                 held_pending()
                 ));
          released = 1'b1;
        end
      end
      room = max_outstanding == 0 || bursts - bursts_done < max_outstanding;
      axi_arready <= ($urandom_range(99, 0) < arready_percent) && room;
      rst_low_q = !rst_n;
      shown_q   = axi_arvalid;
      taken_q   = axi_arvalid && axi_arready;
    end
  end

  // ==========================================================================
  // Read data channel
  // ==========================================================================

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      axi_rvalid <= 1'b0;
      axi_rid    <= '0;
      axi_rdata  <= '0;
      axi_rresp  <= '0;
      axi_rlast  <= 1'b0;
      busy       <= 1'b0;
      beat_index <= 0;

      // Bursts lost with the memory's own reset are not owed
      bursts_done = bursts;
      stale_beats = 0;
      owed_beats  = 0;
      draining    = 1'b0;
      held_address = 1'b0;
    end else begin
      if (axi_rvalid && axi_rready) begin
        beats++;
        if (axi_rresp != 2'b00) begin
          if (error_beats == 0) first_error_cycle = cycle;
          error_beats++;
        end
        if (owed_beats != 0) owed_beats--;
        if (!rst_n) reset_beats++;
        if (axi_rlast) bursts_done++;
        if (stale_beats != 0) begin
          stale_beats--;
          if (stale_beats == 0) stale_drained_cycle = cycle;
        end
      end

      // Every beat owed when rst_n falls belongs to a burst of the old
      // program, because beats return in order.
      if (!rst_n && rst_n_q) begin
        stale_beats = busy ? current.length - beat_index : 0;
        foreach (queue[k]) stale_beats += queue[k].length;
        if (axi_rvalid && !axi_rready) stale_beats++;
        stale_total = stale_beats;
        stale_reset_cycle = cycle;
        draining = 1'b1;
        held_address = axi_arvalid && !axi_arready;
        stale_drained_cycle = 0;
        first_read_after_reset = 0;
        rready_delay = 0;
      end

      // One pause inside a burst once the outstanding count is reached
      if (pause_cycles != 0 && !pause_done && !paused && busy && beat_index != 0 &&
          bursts - bursts_done >= pause_outstanding) begin
        paused = 1'b1;
        pause_start = cycle;
        $display("axi memory: pause of %0d cycles after beat %0d of 0x%08h, %0d bursts out",
                 pause_cycles, beat_index, current.address, bursts - bursts_done);
      end
      if (paused && cycle >= pause_start + longint'(pause_cycles)) begin
        paused = 1'b0;
        pause_done = 1'b1;
      end

      // RVALID stays up with stable data until the handshake
      if (!axi_rvalid || axi_rready) begin
        axi_rvalid <= 1'b0;
        if (!busy && queue.size() > 0 && queue[0].ready_cycle <= cycle &&
            !(in_gate(queue[0].address) && gate_credits == 0)) begin
          if (in_hold(queue[0].address) && hold_until == 0)
            hold_until = cycle + longint'(hold_cycles);
          if (!in_hold(queue[0].address) || released || cycle >= hold_until) begin
            if (in_hold(queue[0].address)) held_bursts++;
            current = queue.pop_front();
            busy = 1'b1;
            beat_index = 0;
            gate_burst = in_gate(current.address);
            if (gate_burst) begin
              gate_credits--;
              gate_bursts++;
            end
          end
        end
        if (busy && !paused && (gate_burst || $urandom_range(99, 0) < rvalid_percent)) begin
          logic [31:0] address;
          address = current.address + 32'(beat_index) * 8;
          if (!inside_regions(address))
            fail($sformatf("read of 0x%08h outside the program's tables", address));
          axi_rvalid <= 1'b1;
          axi_rid <= '0;
          axi_rdata <= mem[(address>>3)%MemWords];
          if (in_fuse(address)) begin
            fuse_beats++;
            fuse_entry_beats[((address-fuse_low)>>7)%4]++;
            if (!fuse_valid) begin
              fuse_early_beats++;
              axi_rdata <= '0;
            end
          end
          axi_rresp  <= (slverr_enable && address >= slverr_low && address <= slverr_high)
                        ? 2'b10 : 2'b00;
          axi_rlast <= (beat_index + 1 == current.length);
          beat_index = beat_index + 1;
          if (beat_index == current.length) begin
            busy = 1'b0;
            if (gate_burst) gate_done_cycle = cycle;
            gate_burst = 1'b0;
          end
        end
      end
    end
  end

  function automatic int unsigned pending();
    return queue.size() + (busy ? 1 : 0);
  endfunction

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

  logic        arvalid_q;
  logic        arready_q;
  logic        [31:0] araddr_q;
  logic        [ 7:0] arlen_q;
  bit                 edge_seen;
  int unsigned        check_edges;

  always @(posedge clk) begin
    rst_n_q   <= rst_n;
    arvalid_q <= axi_arvalid;
    arready_q <= axi_arready;
    araddr_q  <= axi_araddr;
    arlen_q   <= axi_arlen;
    if (arvalid_q && !arready_q && por_n) begin
      if (!axi_arvalid) fail("ARVALID dropped before ARREADY");
      else if (axi_araddr != araddr_q || axi_arlen != arlen_q)
        fail("AR fields changed before ARREADY");
    end
    // The read port is kept out of rst_n. In reset only an address presented
    // before it, or at edge 1 or 2 after it, may be shown, and every owed beat
    // is taken. Not at the first edge, which clears a two-state start behind
    // the reset.
    if (!rst_n) check_edges = rst_n_q ? 1 : check_edges + 1;
    if (edge_seen && por_n && !rst_n && check_edges > 3 && axi_arvalid &&
        !(arvalid_q && !arready_q))
      fail($sformatf("new read address at edge %0d after rst_n", check_edges - 1));
    if (edge_seen && por_n && !rst_n && owed_beats != 0 && !axi_rready)
      fail($sformatf("RREADY low while rst_n is low and %0d beats are owed", owed_beats));
    edge_seen <= 1'b1;
  end

  // RREADY stays high while beats of an old burst are owed. The release of
  // rst_n passes a two-flop synchronizer and RREADY is registered, so the
  // check starts at the fourth edge after the release.
  localparam int unsigned ReleaseEdges = 3;

  logic        [ReleaseEdges-1:0] rst_n_history;
  int unsigned                    release_edges;

  always @(posedge clk) begin
    rst_n_history <= {rst_n_history[ReleaseEdges-2:0], rst_n};
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 1000) release_edges <= release_edges + 1;
    if (rst_n && stale_reset_cycle != 0 && axi_rready && rready_delay == 0) begin
      rready_delay = release_edges + 1;
      $display("axi memory: RREADY high at edge %0d after the rst_n release", rready_delay);
    end
    if (stale_beats != 0 && rst_n && rst_n_history == '1 && !axi_rready)
      fail($sformatf("RREADY low while %0d beats of an old burst are owed", stale_beats));
  end

endmodule
