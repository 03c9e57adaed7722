// ============================================================================
// tb_auth.sv
// Unit testbench for the JTAG unlock and ring access
// ============================================================================

`timescale 1ns / 1ps

module tb_auth;

  import jlb_pkg::*;

  // ==========================================================================
  // Values from the datasheet
  // ==========================================================================

  localparam logic [3:0] IrIdcode = 4'h1;
  localparam logic [3:0] IrChallenge = 4'h8;
  localparam logic [3:0] IrResponse = 4'h9;
  localparam logic [3:0] IrStatus = 4'hA;
  localparam logic [3:0] IrRing = 4'hB;
  localparam logic [3:0] IrBypass = 4'hF;
  localparam logic [31:0] Idcode = 32'h14A4_C001;
  localparam int unsigned ScanBits = 128;
  localparam int unsigned CipherLatency = 34;

  localparam time ClkHalf = 1.111ns;
  localparam time TckHalf = 10ns;
  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned PollLimit = 400;

  // Published test vectors: key, plaintext, ciphertext
  localparam logic [79:0] VecKey[4] = '{
      80'h0,
      80'hFFFF_FFFF_FFFF_FFFF_FFFF,
      80'h0,
      80'hFFFF_FFFF_FFFF_FFFF_FFFF
  };
  localparam logic [63:0] VecText[4] = '{
      64'h0,
      64'h0,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'hFFFF_FFFF_FFFF_FFFF
  };
  localparam logic [63:0] VecCipher[4] = '{
      64'h5579_C138_7B22_8445,
      64'hE72C_46C0_F594_5049,
      64'hA112_FFC7_2F68_417B,
      64'h3333_DCD3_2132_10D2
  };

  // ==========================================================================
  // PRESENT-80 responses of the reference model
  // ==========================================================================

  localparam int unsigned TableKeys = 16;
  localparam int unsigned TableTexts = 128;
  localparam int unsigned TableVectors = 64;

  logic        [79:0] table_key        [ TableKeys];
  logic        [79:0] table_neighbour  [ TableKeys];
  int unsigned        table_texts;
  logic        [63:0] table_text       [TableTexts];
  logic        [63:0] table_cipher     [ TableKeys] [TableTexts];
  logic        [63:0] table_neighbour_cipher[TableKeys] [TableTexts];
  int unsigned        table_words;
  logic        [63:0] table_word       [TableTexts];
  int unsigned        table_vectors;
  logic        [79:0] vector_key       [TableVectors];
  logic        [63:0] vector_text      [TableVectors];
  logic        [63:0] vector_cipher    [TableVectors];
  int unsigned        key_index;
  int unsigned        table_misses;

  // The device key and a key one bit away from it come from the table, so
  // every response the tests need has its ciphertext there.
  task automatic load_table();
    /*verilator no_inline_task*/
    int           fd;
    int           count;
    string        kind;
    logic  [79:0] field [4];
    string        path;

    if (!$value$plusargs("casedir=%s", path)) path = ".";
    path = {path, "/present_table.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    table_texts   = 0;
    table_words   = 0;
    table_vectors = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s %h %h %h %h\n", kind, field[0], field[1], field[2], field[3]);
      if (count < 5) break;
      case (kind)
        "key": begin
          table_key[field[0][3:0]]       = field[1];
          table_neighbour[field[0][3:0]] = field[2];
          table_texts               = 0;
        end
        "text": begin
          table_text[table_texts] = field[1][63:0];
          table_cipher[field[0][3:0]][table_texts] = field[2][63:0];
          table_neighbour_cipher[field[0][3:0]][table_texts] = field[3][63:0];
          table_texts++;
        end
        "word": begin
          table_word[table_words] = field[0][63:0];
          table_words++;
        end
        "vector": begin
          vector_key[table_vectors]    = field[0];
          vector_text[table_vectors]   = field[1][63:0];
          vector_cipher[table_vectors] = field[2][63:0];
          table_vectors++;
        end
        "end": ;
        default: $fatal(1, "TEST FAILED: unknown line %s in %s", kind, path);
      endcase
    end
    $fclose(fd);
    if (table_words == 0 || table_texts == 0) $fatal(1, "TEST FAILED: empty table %s", path);
  endtask

  // Ciphertext from the table; a pair that is not there counts as a miss
  function automatic logic [63:0] ref_encrypt(input logic [63:0] plaintext, input logic [79:0] key);
    for (int t = 0; t < table_texts; t++) begin
      if (table_text[t] == plaintext) begin
        if (key == table_key[key_index]) return table_cipher[key_index][t];
        if (key == table_neighbour[key_index]) return table_neighbour_cipher[key_index][t];
      end
    end
    for (int v = 0; v < table_vectors; v++) begin
      if (vector_key[v] == key && vector_text[v] == plaintext) return vector_cipher[v];
    end
    table_misses++;
    return '0;
  endfunction

  // ==========================================================================
  // Clocks, resets and device models
  // ==========================================================================

  logic             clk;
  logic             tck;
  logic             por_n;
  logic             rst_n;
  logic             trst_n;
  logic             jtag_tms;
  logic             jtag_tdi;
  logic             jtag_tdo;
  logic             jtag_tdo_en;
  logic             trng_valid;
  logic             trng_ready;
  logic      [63:0] trng_data;
  logic             otp_key_valid;
  logic      [79:0] otp_key;
  logic      [79:0] device_key;
  logic             auth_host_req_valid;
  logic             auth_host_req_last;
  logic      [31:0] auth_host_req_data;
  logic             host_auth_req_ready;
  logic             host_auth_cpl_valid;
  chan_cpl_t        host_auth_cpl;
  logic             sched_auth_busy;
  logic             auth_sched_relock_p;
  logic             auth_regs_unlocked;
  logic             auth_regs_lockout;
  logic      [ 1:0] auth_regs_fail_count;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = !clk;
  end

  initial begin
    tck = 1'b0;
    #(3.7ns);
    forever #(TckHalf) tck = !tck;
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

  jlb_auth u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .por_n               (por_n),
      .tck                 (tck),
      .trst_n              (trst_n),
      .jtag_tms            (jtag_tms),
      .jtag_tdi            (jtag_tdi),
      .jtag_tdo            (jtag_tdo),
      .jtag_tdo_en         (jtag_tdo_en),
      .trng_valid          (trng_valid),
      .trng_ready          (trng_ready),
      .trng_data           (trng_data),
      .otp_key_valid       (otp_key_valid),
      .otp_key             (otp_key),
      .auth_host_req_valid (auth_host_req_valid),
      .auth_host_req_last  (auth_host_req_last),
      .auth_host_req_data  (auth_host_req_data),
      .host_auth_req_ready (host_auth_req_ready),
      .host_auth_cpl_valid (host_auth_cpl_valid),
      .host_auth_cpl       (host_auth_cpl),
      .sched_auth_busy     (sched_auth_busy),
      .auth_sched_relock_p (auth_sched_relock_p),
      .auth_regs_unlocked  (auth_regs_unlocked),
      .auth_regs_lockout   (auth_regs_lockout),
      .auth_regs_fail_count(auth_regs_fail_count)
  );

  tb_auth_host u_host (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(auth_host_req_valid),
      .req_last (auth_host_req_last),
      .req_data (auth_host_req_data),
      .req_ready(host_auth_req_ready),
      .cpl_valid(host_auth_cpl_valid),
      .cpl      (host_auth_cpl)
  );

  // TRNG: the words of the table in turn, each after a random gap
  logic [63:0] trng_last;
  int unsigned trng_words;
  int unsigned trng_gap;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      trng_valid <= 1'b0;
      trng_data  <= '0;
      trng_gap   <= 0;
    end else if (trng_valid && trng_ready) begin
      trng_last  <= trng_data;
      trng_words <= trng_words + 1;
      trng_valid <= 1'b0;
      trng_gap   <= $urandom_range(6);
    end else if (!trng_valid) begin
      if (trng_gap == 0) begin
        trng_valid <= 1'b1;
        trng_data  <= table_word[trng_words%table_words];
      end else begin
        trng_gap <= trng_gap - 1;
      end
    end
  end

  // OTP: the key is valid some cycles after power-on
  int unsigned otp_count;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      otp_count     <= 0;
      otp_key_valid <= 1'b0;
    end else if (otp_count < 20) begin
      otp_count <= otp_count + 1;
    end else begin
      otp_key_valid <= 1'b1;
    end
  end

  assign otp_key = otp_key_valid ? device_key : '0;

  // ==========================================================================
  // Standalone cipher for the published vectors
  // ==========================================================================

  logic        cipher_start_p;
  logic [63:0] cipher_block;
  logic [79:0] cipher_key;
  logic [63:0] cipher_expect;
  logic        cipher_done_p;
  logic        cipher_match;

  jlb_present80 u_cipher (
      .clk      (clk),
      .rst_n    (rst_n),
      .start_p  (cipher_start_p),
      .block_in (cipher_block),
      .key_in   (cipher_key),
      .expect_in(cipher_expect),
      .done_p   (cipher_done_p),
      .match    (cipher_match)
  );

  // ==========================================================================
  // Watchdog, monitors and result
  // ==========================================================================

  int unsigned clk_cycles;
  int unsigned errors;
  string       first_error;
  int unsigned relock_pulses;
  logic        forbid_unlock;

  task automatic fail(input string reason);
    /*verilator no_inline_task*/
    if (errors == 0) first_error = reason;
    errors++;
    $display("%t ERROR: %s", $time, reason);
  endtask

  always @(posedge clk) begin
    clk_cycles <= clk_cycles + 1;
    if (clk_cycles > WatchdogCycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end
  end

  always @(posedge clk) begin
    if (auth_sched_relock_p === 1'b1) relock_pulses <= relock_pulses + 1;
    if (forbid_unlock && (auth_regs_unlocked === 1'b1)) fail("unlocked in a test that forbids it");
    if (!u_dut.engine_rst_n && trng_valid && trng_ready) fail("TRNG word taken in reset");
  end

  // ==========================================================================
  // JTAG driver
  // ==========================================================================

  task automatic jtag_clock(input logic tms, input logic tdi, output logic tdo);
    /*verilator no_inline_task*/
    @(negedge tck);
    jtag_tms = tms;
    jtag_tdi = tdi;
    @(posedge tck);
    tdo = jtag_tdo;
  endtask

  task automatic tap_idle(input int unsigned cycles);
    /*verilator no_inline_task*/
    logic unused;
    repeat (cycles) jtag_clock(1'b0, 1'b0, unused);
  endtask

  task automatic tap_reset();
    /*verilator no_inline_task*/
    logic unused;
    repeat (5) jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
  endtask

  task automatic tap_ir(input logic [3:0] code, output logic [3:0] captured);
    /*verilator no_inline_task*/
    logic unused;
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    for (int i = 0; i < 4; i++) begin
      jtag_clock(i == 3, code[i], captured[i]);
      if (jtag_tdo_en !== 1'b1) fail("tdo_en low while shifting the instruction");
    end
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    if (jtag_tdo_en !== 1'b0) fail("tdo_en high outside a shift state");
  endtask

  // Instruction scan that stops in Exit1-IR
  task automatic tap_ir_to_exit(input logic [3:0] code);
    /*verilator no_inline_task*/
    logic unused;
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    for (int i = 0; i < 4; i++) begin
      jtag_clock(i == 3, code[i], unused);
    end
  endtask

  task automatic load_ir(input logic [3:0] code);
    /*verilator no_inline_task*/
    logic [3:0] captured;
    tap_ir(code, captured);
    if (captured[1:0] !== 2'b01) fail($sformatf("IR capture %b", captured));
  endtask

  task automatic tap_dr(input int unsigned length, input logic [ScanBits-1:0] data_in,
                        output logic [ScanBits-1:0] data_out);
    /*verilator no_inline_task*/
    logic unused;
    data_out = '0;
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
    for (int i = 0; i < length; i++) begin
      jtag_clock(i == length - 1, data_in[i], data_out[i]);
      if (jtag_tdo_en !== 1'b1) fail("tdo_en low while shifting data");
    end
    jtag_clock(1'b1, 1'b0, unused);
    jtag_clock(1'b0, 1'b0, unused);
  endtask

  // ==========================================================================
  // Tester operations
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    logic       ring_pending;
    logic       challenge_fresh;
    logic       busy;
    logic [1:0] fail_count;
    logic       lockout;
    logic       unlocked;
  } status_t;

  typedef struct packed {
    logic        done;
    logic        refused;
    logic        link_error;
    logic [15:0] code;
    logic [31:0] rdata;
  } ring_status_t;

  task automatic read_status(output status_t status);
    /*verilator no_inline_task*/
    logic [ScanBits-1:0] data;
    load_ir(IrStatus);
    tap_dr(8, '0, data);
    status = status_t'(data[7:0]);
  endtask

  task automatic wait_settled(output status_t status);
    /*verilator no_inline_task*/
    int unsigned polls = 0;
    load_ir(IrStatus);
    do begin
      logic [ScanBits-1:0] data;
      tap_idle(4);
      tap_dr(8, '0, data);
      status = status_t'(data[7:0]);
      polls++;
    end while ((!status.valid || status.busy) && (polls < PollLimit));
    if (polls >= PollLimit) fail("status never settled");
  endtask

  task automatic get_challenge_loaded(output logic [63:0] challenge);
    /*verilator no_inline_task*/
    logic        [ScanBits-1:0] data;
    int unsigned                polls = 0;
    do begin
      tap_idle(4);
      tap_dr(65, '0, data);
      polls++;
    end while (!data[64] && (polls < PollLimit));
    if (!data[64]) fail("challenge never became ready");
    challenge = data[63:0];
    if (challenge !== trng_last) begin
      fail($sformatf("challenge %h is not the last TRNG word %h", challenge, trng_last));
    end
  endtask

  task automatic get_challenge(output logic [63:0] challenge);
    /*verilator no_inline_task*/
    load_ir(IrChallenge);
    get_challenge_loaded(challenge);
  endtask

  task automatic submit_response(input logic [63:0] response);
    /*verilator no_inline_task*/
    logic [ScanBits-1:0] data;
    load_ir(IrResponse);
    tap_dr(64, ScanBits'(response), data);
    if (data[63:0] !== '0) fail("RESPONSE captured a non-zero value");
  endtask

  task automatic attempt(input logic [63:0] response, output status_t status);
    /*verilator no_inline_task*/
    submit_response(response);
    wait_settled(status);
  endtask

  task automatic unlock();
    /*verilator no_inline_task*/
    logic    [63:0] challenge;
    status_t        status;
    get_challenge(challenge);
    attempt(ref_encrypt(challenge, device_key), status);
    if (!status.unlocked || !auth_regs_unlocked) fail("correct response did not unlock");
  endtask

  task automatic ring_access(input logic [3:0] dst, input logic write, input logic [10:0] addr,
                             input logic [31:0] wdata, output ring_status_t result);
    /*verilator no_inline_task*/
    logic        [ScanBits-1:0] data;
    int unsigned                polls = 0;
    load_ir(IrRing);
    tap_dr(51, ScanBits'({2'b00, 1'b1, dst, write, addr, wdata}), data);
    do begin
      tap_idle(4);
      tap_dr(51, '0, data);
      polls++;
    end while (!data[50] && (polls < PollLimit));
    result = ring_status_t'(data[50:0]);
    if (!result.done) fail("ring request never completed");
  endtask

  // The status is valid only once the engine has sent it after a reset of
  // either side, so it is polled until valid
  task automatic expect_count(input int unsigned count, input logic lockout, input string where);
    /*verilator no_inline_task*/
    status_t     status;
    int unsigned polls = 0;
    read_status(status);
    while (!status.valid && polls < PollLimit) begin
      tap_idle(4);
      read_status(status);
      polls++;
    end
    if (!status.valid) fail($sformatf("%s: status never valid", where));
    if (status.fail_count != count[1:0] || status.lockout != lockout ||
        auth_regs_fail_count != count[1:0] || auth_regs_lockout != lockout) begin
      fail($sformatf(
           "%s: failure count %0d/%0d lockout %0d/%0d, expected %0d %0d",
           where,
           status.fail_count,
           auth_regs_fail_count,
           status.lockout,
           auth_regs_lockout,
           count,
           lockout
           ));
    end
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================

  task automatic ctl_reset(input int unsigned cycles);
    /*verilator no_inline_task*/
    #(0.3ns);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(0.2ns);
    rst_n = 1'b1;
  endtask

  task automatic power_on();
    /*verilator no_inline_task*/
    // Assert the resets after time zero, so that flops started from two-state values see an edge
    if ($time == 0) begin
      por_n  = 1'b1;
      rst_n  = 1'b1;
      trst_n = 1'b1;
      #1ps;
    end
    por_n  = 1'b0;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #(40ns);
    por_n = 1'b1;
    repeat (4) @(posedge clk);
    #(0.2ns);
    rst_n  = 1'b1;
    trst_n = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_present_vectors();
    /*verilator no_inline_task*/
    logic [63:0] plain;
    logic [79:0] key;
    logic [63:0] expected;
    int unsigned latency;
    int unsigned pick;
    for (int v = 0; v < 4; v++) begin
      if (ref_encrypt(VecText[v], VecKey[v]) !== VecCipher[v]) begin
        fail($sformatf("reference model fails vector %0d", v));
      end
    end
    for (int v = 0; v < 24; v++) begin
      if (v < 4) begin
        plain    = VecText[v];
        key      = VecKey[v];
        expected = VecCipher[v];
      end else begin
        pick     = $urandom_range(table_vectors - 1);
        plain    = vector_text[pick];
        key      = vector_key[pick];
        expected = ref_encrypt(plain, key);
      end
      for (int flip = 0; flip < 2; flip++) begin
        logic [63:0] compared;
        compared = flip ? expected ^ (64'h1 << $urandom_range(63)) : expected;
        @(negedge clk);
        cipher_start_p = 1'b1;
        cipher_block   = plain;
        cipher_key     = key;
        cipher_expect  = compared;
        @(negedge clk);
        cipher_start_p = 1'b0;
        cipher_block   = '0;
        cipher_key     = '0;
        latency        = 1;
        while (!cipher_done_p && latency < 100) begin
          @(negedge clk);
          latency++;
        end
        if (latency != CipherLatency) fail($sformatf("cipher result after %0d cycles", latency));
        if (cipher_match !== !flip) begin
          fail($sformatf("vector %0d flip %0d: match %b", v, flip, cipher_match));
        end
        if (u_cipher.key_q !== '0) fail("key register not cleared after a computation");
      end
    end
  endtask

  task automatic test_unlock();
    /*verilator no_inline_task*/
    logic    [ScanBits-1:0] data;
    status_t                status;
    tap_dr(32, '0, data);
    if (data[31:0] !== Idcode) fail($sformatf("IDCODE %h", data[31:0]));
    read_status(status);
    if (!status.valid || status.unlocked || status.fail_count != 0) fail("bad status after reset");
    forbid_unlock = 1'b0;
    unlock();
    expect_count(0, 1'b0, "after unlock");
  endtask

  task automatic test_wrong_response();
    /*verilator no_inline_task*/
    logic    [63:0] challenge;
    status_t        status;
    forbid_unlock = 1'b1;
    for (int i = 0; i < 2; i++) begin
      get_challenge(challenge);
      attempt(ref_encrypt(challenge, device_key) ^ (64'h1 << $urandom_range(63)), status);
      if (status.unlocked) fail("wrong response unlocked");
      expect_count(i + 1, 1'b0, "after a wrong response");
    end
    // Response computed with a key one bit away
    get_challenge(challenge);
    attempt(ref_encrypt(challenge, table_neighbour[key_index]), status);
    expect_count(3, 1'b1, "after a response under the wrong key");
  endtask

  task automatic test_lockout();
    /*verilator no_inline_task*/
    logic    [63:0] challenge;
    status_t        status;
    for (int i = 0; i < 3; i++) begin
      get_challenge(challenge);
      attempt(~ref_encrypt(challenge, device_key), status);
    end
    expect_count(3, 1'b1, "after three failures");
    forbid_unlock = 1'b1;
    get_challenge(challenge);
    attempt(ref_encrypt(challenge, device_key), status);
    if (status.unlocked) fail("unlocked while locked out");
    expect_count(3, 1'b1, "after a correct response in lockout");

    ctl_reset(8);
    expect_count(3, 1'b1, "after rst_n");
    trst_n = 1'b0;
    #(50ns);
    trst_n = 1'b1;
    tap_reset();
    expect_count(3, 1'b1, "after trst_n");

    power_on();
    forbid_unlock = 1'b0;
    tap_reset();
    expect_count(0, 1'b0, "after por_n");
    unlock();
  endtask

  task automatic test_stale_challenge();
    /*verilator no_inline_task*/
    logic    [63:0] challenge;
    logic    [63:0] first;
    status_t        status;
    // No challenge since reset, so the engine encrypts its cleared challenge
    forbid_unlock = 1'b1;
    attempt(ref_encrypt('0, device_key), status);
    if (status.unlocked) fail("response without a challenge unlocked");
    expect_count(1, 1'b0, "response without a challenge");

    // Second response to one challenge
    forbid_unlock = 1'b0;
    get_challenge(challenge);
    attempt(ref_encrypt(challenge, device_key), status);
    if (!status.unlocked) fail("first response did not unlock");
    attempt(ref_encrypt(challenge, device_key), status);
    if (status.unlocked) fail("second response to one challenge kept access");
    expect_count(2, 1'b0, "second response to one challenge");
    if (relock_pulses != 1) fail($sformatf("%0d relock pulses, expected 1", relock_pulses));

    // Response to a superseded challenge
    get_challenge(first);
    get_challenge(challenge);
    attempt(ref_encrypt(first, device_key), status);
    if (status.unlocked) fail("response to a superseded challenge unlocked");
    expect_count(3, 1'b1, "response to a superseded challenge");
  endtask

  task automatic check_refused(input string where);
    /*verilator no_inline_task*/
    ring_status_t result;
    int unsigned  beats;
    beats = u_host.beats_total;
    ring_access(4'h2, 1'b1, 11'h021, 32'h1234_5678, result);
    if (!result.refused) fail($sformatf("%s: ring request not refused", where));
    repeat (200) @(posedge clk);
    if (u_host.beats_total != beats) fail($sformatf("%s: ring traffic from a refusal", where));
  endtask

  task automatic check_ring(input int unsigned requests);
    /*verilator no_inline_task*/
    ring_status_t result;
    for (int i = 0; i < requests; i++) begin
      logic        [ 3:0] dst;
      logic               write;
      logic        [10:0] addr;
      logic        [31:0] wdata;
      int unsigned        count;
      chan_cmd_t          head;
      chan_cpl_t          cpl;
      dst   = 4'($urandom_range(3));
      write = 1'($urandom);
      addr  = 11'($urandom);
      wdata = $urandom;
      count = u_host.requests.size();
      ring_access(dst, write, addr, wdata, result);
      if (u_host.requests.size() != count + 1) begin
        fail("ring request did not reach the channel once");
        continue;
      end
      head = chan_cmd_t'(u_host.requests[count].beats[0]);
      if (head.dst != dst || head.op != (write ? OP_WRITE : OP_READ) || head.len != 1 ||
          head.addr != addr || head.reserved != 0) begin
        fail($sformatf("ring request head %h", u_host.requests[count].beats[0]));
      end
      if (u_host.requests[count].beats.size() != (write ? 2 : 1)) fail("ring request length");
      if (write && u_host.requests[count].beats[1] != wdata) fail("ring write data");
      cpl = u_host.completions[count];
      if (result.refused || result.link_error != cpl.link_error || result.code != cpl.code ||
          result.rdata != cpl.rdata[0]) begin
        fail($sformatf("ring result %h for completion %h", result, cpl));
      end
      if (!write && !cpl.link_error && result.rdata != u_host.read_value(dst, addr)) begin
        fail("ring read data");
      end
    end
  endtask

  task automatic test_ring_locked();
    /*verilator no_inline_task*/
    forbid_unlock = 1'b1;
    check_refused("locked");
  endtask

  task automatic test_ring_access();
    /*verilator no_inline_task*/
    u_host.error_pct = 30;
    unlock();
    check_ring(16);
  endtask

  task automatic test_unlock_busy();
    /*verilator no_inline_task*/
    status_t status;
    sched_auth_busy = 1'b1;
    unlock();
    check_refused("program running");
    read_status(status);
    if (!status.unlocked) fail("busy refusal relocked");
    sched_auth_busy = 1'b0;
    check_ring(4);
  endtask

  // sched_auth_busy rising around the moment a request is taken: either it is
  // refused with no traffic, or it reaches the channel once
  task automatic test_ring_busy_edge();
    /*verilator no_inline_task*/
    int unsigned refused = 0;
    unlock();
    for (int i = 0; i < 16; i++) begin
      ring_status_t result;
      int unsigned  count;
      count = u_host.requests.size();
      fork
        ring_access(4'h1, 1'b0, 11'h031, '0, result);
        begin
          repeat (560 + i * 8) @(posedge clk);
          sched_auth_busy = 1'b1;
        end
      join
      repeat (100) @(posedge clk);
      sched_auth_busy = 1'b0;
      if (result.refused) begin
        refused++;
        if (u_host.requests.size() != count) fail("refused request reached the channel");
      end else if (u_host.requests.size() != count + 1 || result.rdata != u_host.read_value(
              4'h1, 11'h031
          )) begin
        fail("accepted request did not reach the channel once");
      end
    end
    if (refused == 0 || refused == 16) fail($sformatf("%0d of 16 refused", refused));
  endtask

  // rst_n while the cipher runs: the attempt is abandoned and counts nothing
  task automatic test_rst_engine();
    /*verilator no_inline_task*/
    logic    [63:0] challenge;
    status_t        status;
    for (int i = 0; i < 6; i++) begin
      tap_reset();
      wait (!auth_regs_unlocked);
      forbid_unlock = 1'b1;
      get_challenge(challenge);
      fork
        submit_response(ref_encrypt(challenge, device_key));
        begin
          @(posedge u_dut.u_engine.u_cipher.busy_q);
          repeat ($urandom_range(28, 1)) @(posedge clk);
          #(($urandom_range(2000)) * 1ps);
          rst_n = 1'b0;
          repeat (3) @(posedge clk);
          #(0.2ns);
          if (u_dut.u_engine.u_cipher.key_q !== '0) fail("key register kept through rst_n");
          repeat (2) @(posedge clk);
          #(0.2ns);
          rst_n = 1'b1;
        end
      join
      wait_settled(status);
      if (status.unlocked || auth_regs_unlocked) fail("interrupted attempt unlocked");
      expect_count(0, 1'b0, "after an interrupted attempt");
      forbid_unlock = 1'b0;
      unlock();
    end
  endtask

  // rst_n around the failure count update: well before the result the attempt
  // is abandoned, well after it the count has grown, never anything else
  task automatic test_rst_fail_update();
    /*verilator no_inline_task*/
    localparam time Cycle = 2222ps;
    logic        [63:0] challenge;
    int unsigned        count;
    time                reset_time;
    time                done_time;
    int unsigned        early = 0;
    int unsigned        late = 0;
    for (int i = 0; i < 40; i++) begin
      count = auth_regs_fail_count;
      get_challenge(challenge);
      done_time = 0;
      fork
        begin
          @(posedge u_dut.u_engine.cipher_done_p);
          done_time = $time;
        end
      join_none
      fork
        submit_response(~challenge);
        begin
          @(posedge u_dut.u_engine.cipher_start_p);
          #(31 * Cycle + i * 370ps + 50ps);
          reset_time = $time;
          rst_n = 1'b0;
          repeat (4) @(posedge clk);
          #(0.2ns);
          rst_n = 1'b1;
        end
      join
      repeat (20) @(posedge clk);
      disable fork;
      if (!(auth_regs_fail_count == count || auth_regs_fail_count == count + 1)) begin
        fail($sformatf("failure count %0d after %0d", auth_regs_fail_count, count));
      end
      if (done_time == 0 || reset_time + 2 * Cycle < done_time) begin
        early++;
        if (auth_regs_fail_count != count) fail("abandoned attempt counted");
      end else if (reset_time > done_time + 3 * Cycle) begin
        late++;
        if (auth_regs_fail_count != count + 1) fail("completed failure lost to rst_n");
      end
      if (auth_regs_lockout != (auth_regs_fail_count == 3)) fail("lockout disagrees with count");
      if (auth_regs_lockout) begin
        power_on();
        tap_reset();
      end
    end
    if (early == 0 || late == 0) fail($sformatf("sweep missed a side: %0d %0d", early, late));
  endtask

  task automatic test_trst();
    /*verilator no_inline_task*/
    logic        [ScanBits-1:0] data;
    int unsigned                pulses;
    int unsigned                requests;
    int unsigned                beats;
    status_t                    status;
    logic        [        63:0] challenge;
    unlock();
    pulses   = relock_pulses;
    jtag_tms = 1'b1;
    #(3ns);
    trst_n = 1'b0;
    #(70ns);
    @(negedge tck);
    jtag_tms = 1'b0;
    #(TckHalf - 1ns);
    trst_n = 1'b1;
    // First TCK edge after the release leaves Test-Logic-Reset
    tap_dr_from_reset(32, data);
    if (data[31:0] !== Idcode) fail($sformatf("IDCODE %h right after trst_n", data[31:0]));
    repeat (20) @(posedge clk);
    if (auth_regs_unlocked) fail("trst_n did not relock");
    if (relock_pulses != pulses + 1) fail("no single relock pulse for trst_n");

    // trst_n leaves no ring request and no result behind
    requests = u_host.requests.size();
    beats    = u_host.beats_total;
    load_ir(IrRing);
    tap_dr(51, '0, data);
    if (data[50:48] !== 3'b000) begin
      fail($sformatf("RING_ACCESS result %h after trst_n, expected done clear", data[50:0]));
    end
    read_status(status);
    if (status.ring_pending) fail("ring request pending after trst_n");
    if (u_host.requests.size() != requests || u_host.beats_total != beats) begin
      fail("ring traffic after trst_n");
    end
    expect_count(0, 1'b0, "after trst_n");

    // trst_n with a correct response in flight
    get_challenge(challenge);
    submit_response(ref_encrypt(challenge, device_key));
    #($urandom_range(60) * 1ns);
    trst_n = 1'b0;
    #(30ns);
    trst_n = 1'b1;
    tap_reset();
    wait_settled(status);
    if (status.unlocked) fail("access open after trst_n");
    expect_count(0, 1'b0, "trst_n during an attempt");

    // trst_n with a slow ring request out. A request while it is still out
    // is refused, and its late completion answers nothing.
    unlock();
    u_host.extra_delay = 40_000;
    load_ir(IrRing);
    tap_dr(51, ScanBits'({2'b00, 1'b1, 4'h1, 1'b0, 11'h011, 32'h0}), data);
    wait (u_host.requests.size() > 0);
    u_host.extra_delay = 0;
    trst_n = 1'b0;
    #(30ns);
    trst_n = 1'b1;
    tap_reset();
    unlock();
    if (u_host.completions.size() != 0) fail("slow request completed too early for the test");
    check_refused("request still out");
    wait (u_host.completions.size() == 1);
    repeat (100) @(posedge clk);
    check_ring(3);
  endtask

  // Drive TMS low on the first edge after a reset, then scan DR
  task automatic tap_dr_from_reset(input int unsigned length, output logic [ScanBits-1:0] data);
    /*verilator no_inline_task*/
    @(posedge tck);
    #(1ns);
    if (u_dut.u_tap.state_q.name() != "TAP_IDLE") fail("TAP ignored the first TCK edge");
    tap_dr(length, '0, data);
  endtask

  task automatic test_tlr();
    /*verilator no_inline_task*/
    ring_status_t        result;
    int unsigned         pulses;
    int unsigned         requests;
    int unsigned         beats;
    logic [ScanBits-1:0] data;
    status_t             status;
    unlock();
    pulses = relock_pulses;
    tap_reset();
    repeat (100) @(posedge clk);
    if (auth_regs_unlocked) fail("Test-Logic-Reset did not relock");
    if (relock_pulses != pulses + 1) fail("no single relock pulse for Test-Logic-Reset");
    check_refused("after Test-Logic-Reset");
    unlock();

    // With no request pending, Test-Logic-Reset sends nothing and leaves no result
    check_ring(1);
    requests = u_host.requests.size();
    beats    = u_host.beats_total;
    tap_reset();
    tap_idle(40);
    load_ir(IrRing);
    tap_dr(51, '0, data);
    result = ring_status_t'(data[50:0]);
    if (result.done || result.refused || result.link_error) begin
      fail($sformatf("RING_ACCESS result %h after Test-Logic-Reset, expected done clear", result));
    end
    read_status(status);
    if (status.ring_pending) fail("ring request pending after Test-Logic-Reset");
    repeat (200) @(posedge clk);
    if (u_host.requests.size() != requests || u_host.beats_total != beats) begin
      fail("ring traffic from a Test-Logic-Reset");
    end
  endtask

  // Release a reset just before the TCK edge that updates a CHALLENGE
  // instruction, so the request meets the controller as it leaves reset
  task automatic release_into_update(input logic por);
    /*verilator no_inline_task*/
    logic           unused;
    logic    [63:0] challenge;
    status_t        status;
    // Park in Pause-IR while the reset is held
    tap_ir_to_exit(IrChallenge);
    jtag_clock(1'b0, 1'b0, unused);
    #(0.3ns);
    if (por) por_n = 1'b0;
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    // por_n resets the TAP too, so it is walked back to Pause-IR while rst_n is held
    if (por) begin
      if (u_dut.u_tap.state_q.name() != "TAP_RESET" || jtag_tdo_en !== 1'b0)
        fail("TAP not in Test-Logic-Reset with jtag_tdo_en low while por_n is low");
      por_n = 1'b1;
      tap_reset();
      tap_ir_to_exit(IrChallenge);
      jtag_clock(1'b0, 1'b0, unused);
    end
    por_n = 1'b1;
    jtag_clock(1'b1, 1'b0, unused);
    @(negedge tck);
    jtag_tms = 1'b1;
    #(TckHalf - 1ns);
    rst_n = 1'b1;
    @(posedge tck);
    #(1ns);
    if (u_dut.u_tap.state_q.name() != "TAP_UPDATE_IR") fail("TAP not in Update-IR");
    jtag_clock(1'b0, 1'b0, unused);
    get_challenge_loaded(challenge);
    attempt(ref_encrypt(challenge, device_key), status);
    if (!status.unlocked) fail($sformatf("no unlock right after %s", por ? "por_n" : "rst_n"));
  endtask

  task automatic test_reset_first_access();
    /*verilator no_inline_task*/
    logic    [ScanBits-1:0] data;
    status_t                status;
    unlock();
    release_into_update(1'b0);
    release_into_update(1'b1);
    expect_count(0, 1'b0, "after por_n");

    // Leaving Test-Logic-Reset straight into a scan
    tap_reset();
    tap_dr(32, '0, data);
    if (data[31:0] !== Idcode) fail("IDCODE after Test-Logic-Reset");
    read_status(status);
    if (status.unlocked) fail("open after Test-Logic-Reset");
  endtask

  // por_n released at phases across one TCK period, 30 ps up to almost a
  // period before the next rising edge. With TMS held low the TAP stays in
  // Test-Logic-Reset through the two edges of the release synchronizer and
  // enters Run-Test/Idle at the third. Each release is followed by the
  // tester's own sequence of five TCK with TMS high and an IDCODE scan.
  task automatic test_por_phases();
    /*verilator no_inline_task*/
    localparam int unsigned Phases = 16;
    localparam realtime TckPeriod = 2 * TckHalf;
    localparam int unsigned SyncEdges = 2;
    logic [ScanBits-1:0] data;
    logic                unused;
    realtime             lead;
    string               state;

    for (int unsigned k = 0; k < Phases; k++) begin
      lead = 30ps + k * TckPeriod / Phases;

      // Leave the TAP in Pause-IR, then por_n alone with TMS low
      unlock();
      tap_ir_to_exit(IrChallenge);
      jtag_clock(1'b0, 1'b0, unused);
      @(posedge tck);
      #(1ns);
      por_n = 1'b0;
      #(45ns);
      if (u_dut.u_tap.state_q.name() != "TAP_RESET" || jtag_tdo_en !== 1'b0)
        fail("TAP not in Test-Logic-Reset with jtag_tdo_en low while por_n is low");
      @(posedge tck);
      #(TckPeriod - lead);
      por_n = 1'b1;

      for (int unsigned edge_number = 1; edge_number <= SyncEdges + 1; edge_number++) begin
        @(posedge tck);
        #(1ns);
        state = u_dut.u_tap.state_q.name();
        if (edge_number <= SyncEdges && state != "TAP_RESET") begin
          fail($sformatf("por_n released %0.0f ps before an edge: TAP in %s at edge %0d", lead / 1ps,
                         state, edge_number));
        end else if (edge_number == SyncEdges + 1 && state != "TAP_IDLE") begin
          fail($sformatf("por_n released %0.0f ps before an edge: TAP in %s at the first TMS-low edge",
                         lead / 1ps, state));
        end
        if (jtag_tdo_en !== 1'b0) fail("jtag_tdo_en high after por_n before any scan");
      end
      tap_dr(32, '0, data);
      if (data[31:0] !== Idcode)
        fail($sformatf("IDCODE %h after por_n released %0.0f ps before an edge", data[31:0], lead / 1ps));

      // The tester's sequence after por_n, released at the same phase
      @(posedge tck);
      #(1ns);
      por_n = 1'b0;
      #(45ns);
      @(posedge tck);
      #(TckPeriod - lead);
      por_n = 1'b1;
      tap_reset();
      tap_dr(32, '0, data);
      if (data[31:0] !== Idcode)
        fail($sformatf("IDCODE %h after the tester's reset sequence", data[31:0]));
      expect_count(0, 1'b0, "after por_n");
    end
    unlock();
  endtask

  // rst_n with a ring request out: it completes as a link error or normally
  task automatic test_rst_ring();
    /*verilator no_inline_task*/
    ring_status_t result;
    logic [ScanBits-1:0] data;
    int unsigned lost = 0;
    for (int i = 0; i < 8; i++) begin
      int unsigned count;
      unlock();
      count = u_host.requests.size();
      load_ir(IrRing);
      tap_dr(51, ScanBits'({2'b00, 1'b1, 4'h3, 1'b0, 11'h033, 32'h0}), data);
      repeat ($urandom_range(120, 10)) @(posedge clk);
      ctl_reset($urandom_range(6, 1));
      do begin
        tap_idle(4);
        tap_dr(51, '0, data);
      end while (!data[50]);
      result = ring_status_t'(data[50:0]);
      if (result.refused) fail("request lost to rst_n reported as refused");
      if (result.link_error && u_host.completions.size() > count) begin
        if (u_host.completions[count].link_error == 1'b0) lost++;
      end else if (!result.link_error && result.rdata != u_host.read_value(4'h3, 11'h033)) begin
        fail("ring result across rst_n");
      end
      if (auth_regs_unlocked) fail("rst_n left access open");
    end
    if (lost == 0) $display("note: no request was cut by rst_n after its completion");
  endtask

  // Every instruction code, scanned past its register: the key never appears
  task automatic scan_all(input string where);
    /*verilator no_inline_task*/
    for (int code = 0; code < 16; code++) begin
      logic        [ScanBits-1:0] data_in;
      logic        [ScanBits-1:0] data_out;
      int unsigned                length;
      load_ir(4'(code));
      tap_idle(40);
      data_in = {$urandom, $urandom, $urandom, $urandom};
      if (code == IrRing) data_in[ScanBits-51+48] = 1'b0;
      tap_dr(ScanBits, data_in, data_out);
      unique case (4'(code))
        IrIdcode:    length = 32;
        IrChallenge: length = 65;
        IrResponse:  length = 64;
        IrStatus:    length = 8;
        IrRing:      length = 51;
        default:     length = 1;
      endcase
      for (int b = length; b < ScanBits; b++) begin
        if (data_out[b] !== data_in[b-length]) begin
          fail($sformatf("%s: code %h is not a %0d-bit register", where, code, length));
          break;
        end
      end
      if (length == 1 && data_out[0] !== 1'b0) fail("BYPASS captured a one");
      for (int b = 0; b + 32 <= ScanBits; b++) begin
        for (int k = 0; k + 32 <= 80; k++) begin
          logic [31:0] window;
          logic [31:0] reversed;
          window   = data_out[b+:32];
          reversed = {<<{window}};
          if (window == device_key[k+:32] || reversed == device_key[k+:32]) begin
            fail($sformatf("%s: key bits %0d+ appear in code %h at %0d", where, k, code, b));
          end
        end
      end
    end
  endtask

  task automatic test_key_scan();
    /*verilator no_inline_task*/
    unlock();
    scan_all("after an unlock");
    power_on();
    tap_reset();
    unlock();
    scan_all("after a failed attempt");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unlock";
    load_table();
    key_index       = $urandom_range(TableKeys - 1);
    device_key      = table_key[key_index];
    table_misses    = 0;
    jtag_tms        = 1'b1;
    jtag_tdi        = 1'b0;
    sched_auth_busy = 1'b0;
    cipher_start_p  = 1'b0;
    cipher_block    = '0;
    cipher_key      = '0;
    cipher_expect   = '0;
    forbid_unlock   = 1'b0;
    errors          = 0;
    relock_pulses   = 0;
    trng_words      = 0;
    clk_cycles      = 0;
    trng_last       = '0;
    power_on();
    tap_reset();
    repeat (50) @(posedge clk);

    case (test_name)
      "present_vectors":    test_present_vectors();
      "unlock":             test_unlock();
      "wrong_response":     test_wrong_response();
      "lockout":            test_lockout();
      "stale_challenge":    test_stale_challenge();
      "ring_locked":        test_ring_locked();
      "ring_access":        test_ring_access();
      "unlock_busy":        test_unlock_busy();
      "ring_busy_edge":     test_ring_busy_edge();
      "rst_engine":         test_rst_engine();
      "rst_fail_update":    test_rst_fail_update();
      "trst":               test_trst();
      "tlr":                test_tlr();
      "reset_first_access": test_reset_first_access();
      "key_scan":           test_key_scan();
      "rst_ring":           test_rst_ring();
      "por_phases":         test_por_phases();
      default:              fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (100) @(posedge clk);
    if (u_host.protocol_errors != 0) fail("host channel protocol error");
    if (table_misses != 0) fail($sformatf("%0d ciphertexts missing from the model's table", table_misses));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    end
    $finish;
  end

endmodule
