// ============================================================================
// tb_memmodel.sv
// Bench of the memory collar and repair chain models
// ============================================================================

`timescale 1ns / 1ps

module tb_memmodel;

  import jlb_tb_mem_pkg::*;

  localparam int unsigned NumFields = 6;
  localparam int unsigned SetupWords = 16;

  // ==========================================================================
  // Clock and models
  // ==========================================================================

  logic   clk;
  logic   pwr_on;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  logic        test_en;
  logic [ 2:0] sel;
  logic [15:0] addr;
  logic        we;
  logic        re;
  logic [63:0] wdata;
  logic [63:0] rdata;
  logic        rep_shift;
  logic        rep_update;
  logic        rep_si;
  logic        rep_so;

  jlb_tb_mem_domain u_domain (
      .clk       (clk),
      .gclk      (clk),
      .pwr_on    (pwr_on),
      .iso_req   (1'b1),
      .rst_req   (1'b0),
      .test_en   (test_en),
      .sel       (sel),
      .addr      (addr),
      .we        (we),
      .re        (re),
      .wdata     (wdata),
      .rdata     (rdata),
      .rep_shift (rep_shift),
      .rep_update(rep_update),
      .rep_si    (rep_si),
      .rep_so    (rep_so)
  );

  int unsigned errors;
  string       first_error;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= 20) $error("%s", reason);
  endtask

  // ==========================================================================
  // Engine of the bench
  // ==========================================================================

  logic [31:0] setup[SetupWords];

  typedef struct {
    longint      due;
    logic [63:0] expected;
    logic [63:0] mask;
    int unsigned memory;
    int unsigned background;
    int unsigned element;
    int unsigned operation;
    int unsigned address;
  } read_t;

  typedef struct {
    int unsigned memory;
    int unsigned background;
    int unsigned element;
    int unsigned operation;
    int unsigned address;
    logic [63:0] fail_bits;
  } record_t;

  read_t       reads_pending[$];
  record_t     records      [$];
  logic [ 7:0] flags;
  longint      fail_reads;

  function automatic logic [63:0] background_word(input int unsigned bg, input int unsigned a,
                                                  input mem_geometry_t g);
    int unsigned row;
    int unsigned column;
    logic [63:0] word;

    row = a >> g.col_bits;
    column = a & ((1 << g.col_bits) - 1);
    for (int j = 0; j < 64; j++) begin
      case (bg)
        0: word[j] = 1'b0;
        1: word[j] = (row + column + j) % 2;
        2: word[j] = row % 2;
        default: word[j] = (column + j) % 2;
      endcase
    end
    return g.width == 64 ? word : word & ((64'(1) << g.width) - 1);
  endfunction

  // Read data is taken one cycle after the collar shows it, as a design
  // that registers its inputs does
  always @(posedge clk) begin
    logic [63:0] bits;

    while (reads_pending.size() != 0 && reads_pending[0].due == cycle) begin
      bits = (rdata ^ reads_pending[0].expected) & reads_pending[0].mask;
      if (bits != 0) begin
        flags[reads_pending[0].memory] = 1'b1;
        fail_reads++;
        if (records.size() < 16)
          records.push_back('{reads_pending[0].memory, reads_pending[0].background,
                              reads_pending[0].element, reads_pending[0].operation,
                              reads_pending[0].address, bits});
      end
      void'(reads_pending.pop_front());
    end
  end

  task automatic run_engine(input logic [7:0] mem_enable, input logic [3:0] bg_enable);
    int unsigned   count;
    int unsigned   elements;
    logic   [15:0] element;
    mem_geometry_t g;
    int unsigned   a;
    logic   [63:0] base;
    logic   [63:0] data;

    elements = setup[12][2:0] + 1;
    flags = '0;
    fail_reads = 0;
    records.delete();
    for (int m = 0; m < 8; m++) begin
      if (!mem_enable[m]) continue;
      g = u_domain.geometry[m];
      test_en <= 1'b1;
      sel     <= 3'(m);
      we      <= 1'b0;
      re      <= 1'b0;
      addr    <= '0;
      wdata   <= '0;
      @(posedge clk);
      for (int bg = 0; bg < 4; bg++) begin
        if (!bg_enable[bg]) continue;
        for (int e = 0; e < elements; e++) begin
          element = setup[8+e/2][16*(e%2)+:16];
          count = element[14:12] + 1;
          for (int i = 0; i < g.words; i++) begin
            a = element[15] ? g.words - 1 - i : i;
            base = background_word(bg, a, g);
            for (int k = 0; k < count; k++) begin
              data = element[2*k] ? base ^ ((g.width == 64) ? '1 : (64'(1) << g.width) - 1) : base;
              addr  <= 16'(a);
              we    <= element[2*k+1];
              re    <= !element[2*k+1];
              wdata <= element[2*k+1] ? data : '0;
              if (!element[2*k+1])
                reads_pending.push_back('{cycle + g.latency + 1, data,
                                          (g.width == 64) ? '1 : (64'(1) << g.width) - 1, m, bg,
                                          e, k, a});
              @(posedge clk);
            end
          end
        end
      end
      we    <= 1'b0;
      re    <= 1'b0;
      wdata <= '0;
      repeat (g.latency + 2) @(posedge clk);
    end
    test_en <= 1'b0;
    sel     <= '0;
    addr    <= '0;
    @(posedge clk);
    repeat (2) @(posedge clk);
    if (reads_pending.size() != 0) fail("engine: reads left uncompared");
  endtask

  // ==========================================================================
  // Chain loader of the bench
  // ==========================================================================

  logic [31:0] image[16];
  int unsigned image_len;
  bit          load_mismatch;
  int unsigned load_first;
  bit          load_updated;

  task automatic load_image();
    load_mismatch = 1'b0;
    load_first = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < image_len; k++) begin
        rep_shift <= 1'b1;
        rep_si    <= image[k/32][k%32];
        @(negedge clk);
        if (pass == 1 && rep_so !== image[k/32][k%32] && !load_mismatch) begin
          load_mismatch = 1'b1;
          load_first    = k;
        end
        @(posedge clk);
      end
    end
    rep_shift <= 1'b0;
    rep_si    <= 1'b0;
    repeat (3) @(posedge clk);
    load_updated = !load_mismatch;
    if (!load_mismatch) begin
      rep_update <= 1'b1;
      @(posedge clk);
      rep_update <= 1'b0;
    end
    @(posedge clk);
  endtask

  // ==========================================================================
  // Case script
  // ==========================================================================

  longint      test_en_start;
  int unsigned sessions;
  int unsigned loads;

  task automatic run_case(input string path);
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [63:0] field [NumFields];
    mem_fault_t   fault;
    record_t      r;
    int unsigned  record_index;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%s %h %h %h %h %h %h %s\n", key, field[0], field[1], field[2],
                      field[3], field[4], field[5], label);
      if (count < 8) break;
      case (key)
        "geometry": u_domain.set_geometry(field[0], field[1], field[2], field[3], field[4]);
        "fault": begin
          fault.kind       = fault_kind_e'(field[1][1:0]);
          fault.address    = field[2][15:0];
          fault.bit_index  = field[3][5:0];
          fault.value      = field[3][8];
          fault.rising     = field[3][9];
          fault.inversion  = field[3][10];
          fault.victim     = field[4][15:0];
          fault.victim_bit = field[5][5:0];
          u_domain.add_fault(field[0], fault);
        end
        "clear_faults": u_domain.clear_faults();
        "rdata_stuck": begin
          u_domain.rdata_stuck_mask  = field[0];
          u_domain.rdata_stuck_value = field[1];
        end
        "setup": setup[field[0]] = field[1][31:0];
        "session": begin
          test_en_start = u_domain.test_en_cycles;
          run_engine(field[0][7:0], field[1][3:0]);
          record_index = 0;
          sessions++;
        end
        "expect_session": begin
          if (flags != field[0][7:0] || fail_reads != field[1] ||
              u_domain.test_en_cycles - test_en_start != field[2])
            fail($sformatf(
                 "%s: flags 0x%02h fail reads %0d test enable %0d cycles, model 0x%02h %0d %0d",
                 label, flags, fail_reads, u_domain.test_en_cycles - test_en_start, field[0],
                 field[1], field[2]));
          if (records.size() != field[3])
            fail($sformatf("%s: %0d records, model %0d", label, records.size(), field[3]));
        end
        "expect_record": begin
          if (record_index >= records.size()) begin
            fail($sformatf("%s: record %0d missing", label, record_index));
          end else begin
            r = records[record_index];
            if (r.memory != field[0] || r.background != field[1] || r.element != field[2] ||
                r.operation != field[3] || r.address != field[4] || r.fail_bits != field[5])
              fail($sformatf(
                   "%s record %0d: m%0d bg%0d e%0d op%0d a%0d bits 0x%016h, model %0d %0d %0d %0d %0d 0x%016h",
                   label, record_index, r.memory, r.background, r.element, r.operation,
                   r.address, r.fail_bits, field[0], field[1], field[2], field[3], field[4],
                   field[5]));
          end
          record_index++;
        end
        "chain_fault":
        u_domain.set_chain_fault(chain_fault_kind_e'(field[0][1:0]), field[1], field[2][0]);
        "extra": u_domain.extra_stages = field[0];
        "clear_chain": u_domain.clear_chain();
        "image": image[field[0]] = field[1][31:0];
        "load": begin
          image_len = field[0];
          load_image();
          loads++;
        end
        "expect_load": begin
          if (load_mismatch != field[0][0] || (load_mismatch && load_first != field[1]) ||
              load_updated != field[2][0])
            fail($sformatf(
                 "%s: mismatch %0b first %0d updated %0b, model %0b %0d %0b",
                 label, load_mismatch, load_first, load_updated, field[0][0], field[1],
                 field[2][0]));
        end
        "expect_repair": begin
          if (u_domain.repair_loaded[field[0]] != field[1][40:0])
            fail($sformatf("%s: memory %0d repair register 0x%011h, model 0x%011h", label,
                           field[0], u_domain.repair_loaded[field[0]], field[1][40:0]));
        end
        "power_cycle": begin
          @(negedge clk);
          pwr_on = 1'b0;
          repeat (4) @(posedge clk);
          @(negedge clk);
          pwr_on = 1'b1;
          @(posedge clk);
        end
        "end": ;
        default: fail($sformatf("unknown line %s", key));
      endcase
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string casedir;
    string case_name;

    errors = 0;
    cycle = 0;
    pwr_on = 1'b1;
    test_en = 1'b0;
    sel = '0;
    addr = '0;
    we = 1'b0;
    re = 1'b0;
    wdata = '0;
    rep_shift = 1'b0;
    rep_update = 1'b0;
    rep_si = 1'b0;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "TEST FAILED: no +case");
    // The domain model sets its defaults at time zero
    @(negedge clk);
    u_domain.memory_allowed = 1'b1;
    u_domain.repair_allowed = 1'b1;
    pwr_on = 1'b0;
    repeat (2) @(posedge clk);
    pwr_on = 1'b1;
    u_domain.check_enable = 1'b1;
    @(posedge clk);

    run_case({casedir, "/", case_name, ".txt"});
    if (sessions == 0 && loads == 0) fail("case ran no session and no chain load");
    if (u_domain.errors != 0) fail($sformatf("%0d domain model errors", u_domain.errors));
    $display("MEASURE sessions=%0d loads=%0d cycles=%0d", sessions, loads, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
