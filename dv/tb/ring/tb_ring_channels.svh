// =============================================================================
// tb_ring_channels.svh
// Channel queues, waits and drain of the ring benches
// =============================================================================

// Included at the end of benches that keep pending and outstanding request
// queues and a beat count per channel, a beats() function, an error count, a
// DrainLimit and a MaxCycles

function automatic void fail(string message);
  errors++;
  if (errors <= 30) $display("[%0d] ERROR: %s", cycle, message);
endfunction

function automatic void expect_equal(string what, longint seen, longint expected);
  if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
endfunction

// Beat taken on channel c, returns the request when it was its first beat
function automatic int take_beat(int c);
  int id;
  int first;

  id = pending[c][0];
  first = beat[c] == 0 ? id : -1;
  if (beat[c] == 0) outstanding[c].push_back(id);
  beat[c]++;
  if (beat[c] == beats(id)) begin
    void'(pending[c].pop_front());
    beat[c] = 0;
  end
  return first;
endfunction

// Oldest request on channel c, taken by its completion, or -1
function automatic int complete(int c);
  if (outstanding[c].size() == 0) begin
    fail($sformatf("channel %0d: completion with nothing outstanding", c));
    return -1;
  end
  return outstanding[c].pop_front();
endfunction

task automatic wait_cycles(int count);
  /*verilator no_inline_task*/
  repeat (count) @(posedge clk);
endtask

task automatic drain();
  /*verilator no_inline_task*/
  int guard;
  bit busy;

  guard = 0;
  do begin
    @(posedge clk);
    busy = 1'b0;
    for (int c = 0; c < NumChannels; c++)
      if (pending[c].size() > 0 || outstanding[c].size() > 0) busy = 1'b1;
    guard++;
  end while (busy && guard < DrainLimit);
  if (busy) fail("requests still outstanding after the drain limit");
  wait_cycles(40);
endtask

task automatic finish_test();
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
endtask

initial begin
  wait (cycle > MaxCycles);
  $display("TEST FAILED: cycle limit");
  $finish;
end
