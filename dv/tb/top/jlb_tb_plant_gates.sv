// ============================================================================
// jlb_tb_plant_gates.sv
// Gate-table simulation of the synthesized plant netlist
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_plant_gates #(
    parameter int unsigned NumChains = 512,
    parameter int unsigned NumRandom = 32
) (
    input  logic                        clk,
    input  logic                        gclk,
    input  logic                        active,
    input  logic                        scan_en,
    input  logic        [NumChains-1:0] scan_in,
    input  logic        [NumRandom-1:0] random_in,
    output logic        [NumChains-1:0] scan_out,
    input  logic                        fault_enable,
    input  int unsigned                 fault_net,
    input  logic                        fault_value,
    input  logic                        fault_transition
);

  // ==========================================================================
  // Netlist tables
  // ==========================================================================

  // Net numbering written by the generator: 0 and 1 are the constants, then
  // scan_en, scan_in, random_in, the flop outputs in chain order and the gate
  // outputs in topological order.
  localparam int unsigned MaxGates = 131072;
  localparam int unsigned MaxFlops = NumChains * 32;
  localparam int unsigned NetScanEn = 2;
  localparam int unsigned NetScanIn = 3;
  localparam int unsigned NetRandom = NetScanIn + NumChains;

  typedef enum logic [3:0] {
    CELL_BUF   = 4'd0,
    CELL_INV   = 4'd1,
    CELL_AND2  = 4'd2,
    CELL_NAND2 = 4'd3,
    CELL_OR2   = 4'd4,
    CELL_NOR2  = 4'd5,
    CELL_XOR2  = 4'd6,
    CELL_XNOR2 = 4'd7,
    CELL_MUX2  = 4'd8
  } cell_e;

  logic        [83:0] gate_row  [MaxGates];
  logic        [39:0] flop_row  [MaxFlops];
  int unsigned        gate_a    [      ];
  int unsigned        gate_b    [      ];
  int unsigned        gate_s    [      ];
  int unsigned        gate_y    [      ];
  cell_e              gate_op   [      ];
  int unsigned        flop_d    [      ];
  int unsigned        flop_q    [      ];
  bit                 net       [      ];
  bit                 flop_next [      ];
  int unsigned        num_gates;
  int unsigned        num_nets;
  int unsigned        chain_len;
  bit                 loaded;

  // Transition fault: driver value of the faulty net at its last evaluation
  longint             clk_cycle;
  longint             edge_cycle;
  bit                 last_valid;
  int unsigned        last_net;
  longint             last_cycle;
  bit                 last_driver;
  int unsigned        delay_hits;

  // ==========================================================================
  // Loading
  // ==========================================================================

  task automatic load(input string directory);
    int    fd;
    int    count;
    string path;

    path = {directory, "/plant_size.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $error("plant: cannot open %s", path);
      return;
    end
    count = $fscanf(fd, "%d %d %d", num_gates, num_nets, chain_len);
    $fclose(fd);
    if (count != 3 || num_gates > MaxGates || chain_len * NumChains > MaxFlops) begin
      $error("plant: bad size file %s", path);
      return;
    end

    $readmemh({directory, "/plant_gates.hex"}, gate_row, 0, num_gates - 1);
    $readmemh({directory, "/plant_flops.hex"}, flop_row, 0, chain_len * NumChains - 1);

    gate_a  = new[num_gates];
    gate_b  = new[num_gates];
    gate_s  = new[num_gates];
    gate_y  = new[num_gates];
    gate_op = new[num_gates];
    for (int g = 0; g < num_gates; g++) begin
      gate_op[g] = cell_e'(gate_row[g][83:80]);
      gate_a[g]  = 32'(gate_row[g][79:60]);
      gate_b[g]  = 32'(gate_row[g][59:40]);
      gate_s[g]  = 32'(gate_row[g][39:20]);
      gate_y[g]  = 32'(gate_row[g][19:0]);
    end

    flop_d = new[chain_len * NumChains];
    flop_q = new[chain_len * NumChains];
    flop_next = new[chain_len * NumChains];
    for (int k = 0; k < chain_len * NumChains; k++) begin
      flop_d[k] = 32'(flop_row[k][39:20]);
      flop_q[k] = 32'(flop_row[k][19:0]);
    end

    net = new[num_nets];
    net[1] = 1'b1;
    loaded = 1'b1;
  endtask

  // ==========================================================================
  // Evaluation
  // ==========================================================================

  // A transition fault (fault_value 0 slow-to-rise, 1 slow-to-fall) shows
  // the old driver value for one edge when the previous active edge was
  // exactly one clk cycle earlier.
  function automatic bit drive(int unsigned index, bit value);
    bit shown;

    if (!fault_enable || index != fault_net) return value;
    if (!fault_transition) return fault_value;

    shown = value;
    if (last_valid && last_net == index && last_cycle + 1 == edge_cycle)
      shown = fault_value ? (value | last_driver) : (value & last_driver);
    if (shown != value && !net[NetScanEn]) delay_hits++;
    last_valid  = 1'b1;
    last_net    = index;
    last_cycle  = edge_cycle;
    last_driver = value;
    return shown;
  endfunction

  // One rising edge of the gated clock: inputs as they stood before the edge,
  // every gate in order, then every flop at once.
  task automatic clock_edge();
    bit a;
    bit b;
    bit s;
    bit y;

    net[NetScanEn] = drive(NetScanEn, scan_en);
    for (int c = 0; c < NumChains; c++) begin
      net[NetScanIn+c] = drive(NetScanIn + c, scan_in[c]);
    end
    for (int r = 0; r < NumRandom; r++) begin
      net[NetRandom+r] = drive(NetRandom + r, random_in[r]);
    end

    for (int g = 0; g < num_gates; g++) begin
      a = net[gate_a[g]];
      b = net[gate_b[g]];
      s = net[gate_s[g]];
      unique case (gate_op[g])
        CELL_BUF:   y = a;
        CELL_INV:   y = !a;
        CELL_AND2:  y = a & b;
        CELL_NAND2: y = !(a & b);
        CELL_OR2:   y = a | b;
        CELL_NOR2:  y = !(a | b);
        CELL_XOR2:  y = a ^ b;
        CELL_XNOR2: y = !(a ^ b);
        CELL_MUX2:  y = s ? b : a;
        default:    y = 1'b0;
      endcase
      net[gate_y[g]] = drive(gate_y[g], y);
    end

    for (int k = 0; k < chain_len * NumChains; k++) begin
      flop_next[k] = net[flop_d[k]];
    end
    for (int k = 0; k < chain_len * NumChains; k++) begin
      net[flop_q[k]] = drive(flop_q[k], flop_next[k]);
    end
  endtask

  // The count moves in the NBA region, so an edge of gclk in the same time
  // step reads the number of the cycle that the edge ends.
  always @(posedge clk) clk_cycle <= clk_cycle + 1;

  // The plant runs only while its domain is under test. In function the
  // traffic model stands in for it, and a test reloads every flop anyway.
  always @(posedge gclk) begin
    if (loaded && active) begin
      edge_cycle = clk_cycle;
      clock_edge();
      for (int c = 0; c < NumChains; c++) begin
        scan_out[c] <= net[flop_q[c*chain_len+chain_len-1]];
      end
    end
  end

  // loaded is a 2-state bit, so it starts at zero without an initial block
  // that could run after load()
  initial scan_out = '0;

  // ==========================================================================
  // Flop state from a file
  // ==========================================================================

  // One line per chain, bit i of a line the value of flop f[i]. The scan-out
  // register follows, as after an edge.
  task automatic set_state(input string path);
    int           fd;
    int           count;
    logic [255:0] word;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("plant: cannot open %s", path);
      return;
    end
    for (int c = 0; c < NumChains; c++) begin
      word  = '0;
      count = $fscanf(fd, "%h", word);
      if (count != 1 || $isunknown(word)) begin
        $error("plant: chain %0d missing or unreadable in %s", c, path);
        break;
      end
      for (int i = 0; i < chain_len; i++) net[flop_q[c*chain_len+i]] = word[i];
      scan_out[c] = word[chain_len-1];
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Direct access for the plant self-check
  // ==========================================================================

  function automatic bit flop_value(int unsigned chain, int unsigned position);
    return net[flop_q[chain*chain_len+position]];
  endfunction

endmodule
