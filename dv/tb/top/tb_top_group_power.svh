// ============================================================================
// tb_top_group_power.svh
// Member power drops during group session setup
// ============================================================================

// ==========================================================================
// Settings
// ==========================================================================

localparam int unsigned DropMaxPrograms = 256;
localparam int unsigned DropStateSetup = 1;

// GROUP_STATUS reads before SETUP must have shown
localparam int unsigned DropSetupReads = 2000;

// Links 0 to 4, then the receive ports of nodes 0 to 3
localparam int unsigned DropPorts = NumLinks + NumDomains;

bit          drop_enable;
bit          drop_planned[DropMaxPrograms];
int unsigned drop_member [DropMaxPrograms];
int unsigned drop_delay  [DropMaxPrograms];
int unsigned drop_cycles [DropMaxPrograms];

function automatic bit drop_setting(input string key, input logic [63:0] field[NumFields]);
  case (key)
    "power_drop": begin
      drop_enable = 1'b1;
      drop_planned[field[0]] = 1'b1;
      drop_member[field[0]]  = field[1];
      drop_delay[field[0]]   = field[2];
      drop_cycles[field[0]]  = field[3];
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ==========================================================================
// Packet framing on the ring and at the endpoints
// ==========================================================================

// Every node decides on the header and keeps the decision to the trailer,
// so each link and each receive port carries whole packets whatever the
// power does meanwhile
ring_flit_t  drop_port_flit[DropPorts];
bit          drop_port_open[DropPorts];
int unsigned drop_framing_faults;

assign drop_port_flit[0] = link_flit[0];
assign drop_port_flit[1] = link_flit[1];
assign drop_port_flit[2] = link_flit[2];
assign drop_port_flit[3] = link_flit[3];
assign drop_port_flit[4] = link_flit[4];
assign drop_port_flit[5] = u_device.u_dut.g_domain[0].u_domain.u_node.node_ep_rx_flit;
assign drop_port_flit[6] = u_device.u_dut.g_domain[1].u_domain.u_node.node_ep_rx_flit;
assign drop_port_flit[7] = u_device.u_dut.g_domain[2].u_domain.u_node.node_ep_rx_flit;
assign drop_port_flit[8] = u_device.u_dut.g_domain[3].u_domain.u_node.node_ep_rx_flit;

function automatic string drop_port_name(input int unsigned n);
  if (n < NumLinks) return $sformatf("link %0d", n);
  return $sformatf("receive port of node %0d", n - NumLinks);
endfunction

always @(posedge clk) begin
  ring_flit_t flit;

  for (int n = 0; n < DropPorts; n++) begin
    flit = drop_port_flit[n];
    if (!drop_enable || !u_device.u_dut.ctrl_rst_n) begin
      drop_port_open[n] = 1'b0;
    end else if (flit.valid) begin
      if (flit.sop == drop_port_open[n]) begin
        drop_framing_faults++;
        fail($sformatf("%s: %s at cycle %0d", drop_port_name(n),
                       flit.sop ? "header inside a packet" : "word outside a packet", cycle));
      end
      drop_port_open[n] = !flit.eop;
    end
  end
end

// ==========================================================================
// Power drop
// ==========================================================================

bit          drop_open;
bit          drop_done   [DropMaxPrograms];
int unsigned drop_count;
int unsigned drop_highest;
longint      drop_setup_cycle;

// GROUP_STATUS is read as software would until it shows SETUP, then the
// member's power falls after the case's delay
task automatic drop_power(input int unsigned p);
  /*verilator no_inline_task*/
  logic        [31:0] data;
  int unsigned        d;
  bit                 seen;

  d = drop_member[p];
  seen = 1'b0;
  for (int k = 0; k < DropSetupReads && drop_open && !seen; k++) begin
    u_device.u_apb.read(RegGroupStatus, data);
    seen = data[0] && data[3:1] == DropStateSetup;
  end
  if (!drop_open) return;
  if (!seen) begin
    fail($sformatf("program %0d: GROUP_STATUS never showed SETUP, last 0x%08h", p, data));
    return;
  end
  if (!data[4+d]) fail($sformatf("program %0d: GROUP_STATUS 0x%08h without member %0d", p, data, d));
  drop_setup_cycle = cycle;
  repeat (drop_delay[p]) @(posedge clk);
  @(negedge clk);
  if (!drop_open) return;
  u_device.dom_pwr_on[d] = 1'b0;
  $display("power_drop: program %0d member %0d of %04b off at cycle %0d, %0d after SETUP", p, d,
           data[7:4], cycle, cycle - drop_setup_cycle);
  repeat (drop_cycles[p]) @(posedge clk);
  @(negedge clk);
  u_device.dom_pwr_on[d] = 1'b1;
  $display("power_drop: member %0d on at cycle %0d", d, cycle);

  // The host sees the pin through two flops, so a request that leaves in
  // the first cycles after the rise can have been sent before it saw the
  // loss. Every group request to the member after that must follow a GSYNC.
  repeat (4) @(posedge clk);
  group_gsync_member_armed[d] = 1'b1;
  drop_done[p] = 1'b1;
  drop_count++;
  if (d == group_highest(data[7:4])) drop_highest++;
endtask

// ==========================================================================
// Flow
// ==========================================================================

task automatic drop_case();
  /*verilator no_inline_task*/
  int unsigned planned;

  planned = 0;
  group_setup();
  for (int p = 0; p < group_programs; p++) begin
    if (drop_planned[p]) begin
      planned++;
      drop_open = 1'b1;
      fork
        drop_power(p);
      join_none
    end
    group_run_program(p);
    drop_open = 1'b0;
    if (drop_planned[p] && !drop_done[p])
      fail($sformatf("program %0d ended before the power of member %0d returned", p,
                     drop_member[p]));
  end

  $display("MEASURE power_drops=%0d of %0d highest_member=%0d framing_faults=%0d", drop_count,
           planned, drop_highest, drop_framing_faults);
  if (drop_highest == 0 || drop_highest == drop_count)
    fail($sformatf("%0d of %0d drops at the highest member, both kinds needed", drop_highest,
                   drop_count));
  for (int d = 0; d < NumDomains; d++) begin
    if (group_gsync_member_armed[d])
      fail($sformatf("no group request reached member %0d after its power returned", d));
  end
  group_err_finish();
endtask
