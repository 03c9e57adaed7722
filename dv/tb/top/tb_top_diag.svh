// ============================================================================
// tb_top_diag.svh
// Diagnosis campaign and model unlock responses
// ============================================================================

  // ==========================================================================
  // Unlock responses from the reference model
  // ==========================================================================

  localparam int unsigned MaxTrngWords = 256;

  bit          auth_table_loaded;
  logic [79:0] auth_keys         [           2];
  int unsigned auth_word_count;
  logic [63:0] auth_words        [MaxTrngWords];
  logic [63:0] auth_responses    [MaxTrngWords] [2];
  logic [63:0] auth_wrong        [MaxTrngWords];

  // Key, TRNG words and responses of the case. Without a table the OTP key
  // and the TRNG words are random, and no response can be given.
  task automatic auth_table_load();
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [79:0] field [NumFields];

    auth_table_loaded = 1'b0;
    auth_word_count = 0;
    fd = $fopen({casedir, "/", case_name, ".auth"}, "r");
    if (fd != 0) begin
      while (!$feof(
          fd
      )) begin
        count = $fscanf(
            fd,
            "%s %h %h %h %h %h %h %s\n",
            key,
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5],
            label
        );
        if (count < 8) break;
        case (key)
          "key": begin
            auth_keys[0] = field[0];
            auth_keys[1] = field[1];
          end
          "word": begin
            if (auth_word_count < MaxTrngWords) begin
              auth_words[auth_word_count]        = field[0][63:0];
              auth_responses[auth_word_count][0] = field[1][63:0];
              auth_responses[auth_word_count][1] = field[2][63:0];
              auth_wrong[auth_word_count]        = field[3][63:0];
              auth_word_count++;
            end
          end
          default: fail($sformatf("unknown unlock table line %s", key));
        endcase
      end
      $fclose(fd);
      auth_table_loaded = auth_word_count != 0;
    end

    if (auth_table_loaded) begin
      u_device.otp_key = auth_keys[0];
      for (int k = 0; k < auth_word_count; k++) u_device.trng_words.push_back(auth_words[k]);
    end else begin
      u_device.otp_key = {$urandom, $urandom, 16'($urandom)};
    end
    u_device.trng_data = u_device.trng_word();
  endtask

  // Model ciphertext of a challenge under key 0 or 1 of the table
  task automatic model_response(input logic [63:0] challenge, input int unsigned key_index,
                                output logic [63:0] response);
    /*verilator no_inline_task*/
    response = '0;
    if (!auth_table_loaded) begin
      fail("auth: no unlock table for this case");
      return;
    end
    for (int k = 0; k < auth_word_count; k++) begin
      if (auth_words[k] == challenge) begin
        response = auth_responses[k][key_index];
        return;
      end
    end
    fail($sformatf("auth: challenge 0x%016h is not in the unlock table", challenge));
  endtask

  // ==========================================================================
  // Diagnosis campaign
  // ==========================================================================

  localparam int unsigned DiagMaxSessions = 128;
  localparam int unsigned DiagMaxWindows = 8192;
  localparam int unsigned EndpointFailDepth = 8;
  localparam logic [31:0] FailLogValid = 32'h8000_0000;
  localparam logic [31:0] FailLogOverflow = 32'h4000_0000;

  bit                 diag_enable;
  bit                 diag_done;
  int unsigned        diag_sessions;
  int unsigned        diag_windows;
  int unsigned        diag_domain       [DiagMaxSessions];
  int unsigned        diag_failed       [DiagMaxSessions];
  int unsigned        diag_first        [DiagMaxSessions];
  int unsigned        diag_logged       [DiagMaxSessions];
  string              diag_fault        [DiagMaxSessions];
  logic        [15:0] diag_window       [ DiagMaxWindows];
  logic        [15:0] diag_last         [ DiagMaxWindows];
  logic        [63:0] diag_signature    [ DiagMaxWindows];
  int unsigned        diag_mismatches;
  int unsigned        diag_short_logs;
  int unsigned        diag_entries;

  // Every failing window of each session, from the model
  task automatic diag_read();
    /*verilator no_inline_task*/
    int           fd;
    int           count;
    string        key;
    string        label;
    logic  [63:0] field [NumFields];
    int unsigned  k;

    diag_enable   = 1'b0;
    diag_sessions = 0;
    diag_windows  = 0;
    fd = $fopen({casedir, "/", case_name, ".diag"}, "r");
    if (fd == 0) return;
    diag_enable = 1'b1;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %s\n",
          key,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          label
      );
      if (count < 8) break;
      case (key)
        "session": begin
          k = field[0];
          diag_domain[k] = field[1];
          diag_failed[k] = field[2];
          diag_first[k]  = diag_windows;
          diag_logged[k] = 0;
          diag_fault[k]  = label;
          diag_sessions  = k + 1;
        end
        "window": begin
          diag_window[diag_windows]    = field[1][15:0];
          diag_last[diag_windows]      = field[2][15:0];
          diag_signature[diag_windows] = {field[4][31:0], field[3][31:0]};
          diag_windows++;
        end
        "end": ;
        default: fail($sformatf("unknown diagnosis line %s", key));
      endcase
    end
    $fclose(fd);
  endtask

  task automatic diag_mismatch(input int unsigned session, input string what);
    /*verilator no_inline_task*/
    diag_mismatches++;
    $display("diag mismatch: session %0d domain %0d fault %s: %s", session, diag_domain[session],
             diag_fault[session], what);
    fail($sformatf("diag: session %0d fault %s: %s", session, diag_fault[session], what));
  endtask

  // One entry read from FAIL_LOG0 to FAIL_LOG3 against the next failing
  // window of the session
  task automatic diag_entry(input int unsigned session, input logic [31:0] word[4]);
    /*verilator no_inline_task*/
    int unsigned n;
    int unsigned e;

    n = diag_logged[session];
    diag_logged[session]++;
    diag_entries++;
    if (n >= diag_failed[session]) begin
      diag_mismatch(session, $sformatf(
                    "entry %0d (window %0d) beyond the %0d failing windows of the model",
                    n,
                    word[0][15:0],
                    diag_failed[session]
                    ));
      return;
    end
    e = diag_first[session] + n;
    if (word[0][15:0] != diag_window[e] || word[1][15:0] != diag_last[e] ||
        {word[3], word[2]} != diag_signature[e])
      diag_mismatch(session, $sformatf(
                    "entry %0d: window %0d pattern %0d signature %016h, model %0d %0d %016h",
                    n,
                    word[0][15:0],
                    word[1][15:0],
                    {word[3], word[2]},
                    diag_window[e],
                    diag_last[e],
                    diag_signature[e]
                    ));
  endtask

  // A session is complete once its report is out and the log has been read
  // empty after that. Up to the endpoint's eight entries its log holds every
  // failing window. Past that the drain may have made room for more, but
  // once the endpoint overflows nothing more is logged, so the log is a
  // prefix of the failing windows of at least eight entries.
  task automatic diag_close(input int unsigned session, input int unsigned position);
    /*verilator no_inline_task*/
    int unsigned d;
    int unsigned logged;
    int unsigned failed;

    d      = diag_domain[session];
    logged = diag_logged[session];
    failed = diag_failed[session];
    if (session_index[d] > position + 1)
      fail($sformatf("diag: domain %0d started its next session before session %0d was read", d,
                     session));
    if (failed <= EndpointFailDepth && logged != failed)
      diag_mismatch(session, $sformatf("%0d entries logged, model %0d failing windows", logged,
                                       failed));
    if (failed > EndpointFailDepth && (logged < EndpointFailDepth || logged > failed))
      diag_mismatch(session, $sformatf(
                    "%0d entries logged of %0d failing windows, at least %0d expected",
                    logged,
                    failed,
                    EndpointFailDepth
                    ));
    if (logged < failed) diag_short_logs++;
    $display("diag: session %0d domain %0d fault %s: %0d failing windows, %0d logged", session,
             d, diag_fault[session], failed, logged);
  endtask

  task automatic diag_poll();
    /*verilator no_inline_task*/
    int unsigned        sessions_of[NumDomains] [$];
    int unsigned        position   [NumDomains];
    int unsigned        reported   [NumDomains];
    int unsigned        closed;
    int unsigned        d;
    logic        [31:0] word       [         4];

    for (int k = 0; k < diag_sessions; k++) sessions_of[diag_domain[k]].push_back(k);
    for (int n = 0; n < NumDomains; n++) position[n] = 0;
    closed = 0;
    wait (rst_n);
    while (closed < diag_sessions) begin
      for (int n = 0; n < NumDomains; n++) reported[n] = u_device.u_fc.count(n);

      // Read the log empty
      forever begin
        u_device.u_apb.read(RegFailLog0, word[0]);
        if (!(word[0] & FailLogValid)) break;
        u_device.u_apb.read(RegFailLog1, word[1]);
        u_device.u_apb.read(RegFailLog2, word[2]);
        u_device.u_apb.read(RegFailLog3, word[3]);
        u_device.u_apb.write(RegFailPop, 32'h1);
        if (word[0] & FailLogOverflow) fail("diag: the 16-entry fail log overflowed");
        d = word[0][25:24];
        if (position[d] >= sessions_of[d].size())
          fail($sformatf("diag: fail log entry of domain %0d after its last session", d));
        else diag_entry(sessions_of[d][position[d]], word);
      end

      // Sessions reported before the read are complete
      for (int n = 0; n < NumDomains; n++) begin
        while (position[n] < sessions_of[n].size() && position[n] < reported[n]) begin
          diag_close(sessions_of[n][position[n]], position[n]);
          position[n]++;
          closed++;
        end
      end
      repeat (8) @(posedge clk);
    end
    diag_done = 1'b1;
  endtask

  task automatic diag_finish();
    /*verilator no_inline_task*/
    int unsigned one_window;
    int unsigned every_window;
    int unsigned overflowing;

    if (!diag_enable) return;
    wait (diag_done);
    one_window   = 0;
    every_window = 0;
    overflowing  = 0;
    for (int k = 0; k < diag_sessions; k++) begin
      if (diag_failed[k] == 1) one_window++;
      if (diag_failed[k] == session_patterns[k]) every_window++;
      if (diag_failed[k] > EndpointFailDepth) overflowing++;
    end
    $display("MEASURE diag_sessions=%0d entries=%0d one_window=%0d every_window=%0d %s",
             diag_sessions, diag_entries, one_window, every_window, $sformatf(
             "over_eight=%0d short_logs=%0d mismatches=%0d", overflowing, diag_short_logs,
             diag_mismatches));
    if (diag_sessions < 32) fail($sformatf("diag: %0d sessions, at least 32 wanted", diag_sessions));
    if (one_window == 0 || every_window == 0 || overflowing == 0)
      fail("diag: the campaign lacks a fault of one window, of every window or of over eight");

    // With no log cut short, the end of logging after the eighth entry went unchecked
    if (diag_short_logs == 0) fail("diag: no session's log stopped before its last failing window");
    if (diag_sessions != num_sessions)
      fail($sformatf("diag: %0d sessions in the table, %0d in the program", diag_sessions,
                     num_sessions));
  endtask

  initial begin
    diag_done = 1'b0;
    diag_mismatches = 0;
    diag_short_logs = 0;
    diag_entries = 0;
    wait (u_device.plants_loaded);
    auth_table_load();
    diag_read();
    if (diag_enable) diag_poll();
  end
