// =============================================================================
// tb_ring_clock.svh
// Clock, power flags and links of the ring testbenches
// =============================================================================

// ===========================================================================
// Clock and links
// ===========================================================================

logic                        clk;
logic                        rst_n;
longint                      cycle;

initial begin
  clk = 1'b0;
  forever #1 clk = ~clk;
end

logic       [NumDomains-1:0] dom_pwr_on;
ring_flit_t                  link_raw     [NumLinks];
ring_flit_t                  link_out     [NumLinks];
int                          status_period;
