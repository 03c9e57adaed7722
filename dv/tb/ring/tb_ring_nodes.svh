// =============================================================================
// tb_ring_nodes.svh
// Ring nodes and endpoint links
// =============================================================================

// Included after tb_ring_clock.svh. The bench models the register side of
// each endpoint link.

ring_flit_t                               node_ep_rx_flit     [NumDomains];
ring_flit_t                               ep_node_tx_flit     [NumDomains];
logic         [NumDomains-1:0]            node_ep_tx_ready;
ring_flit_t                               hold_node_tx_flit   [NumDomains];
logic         [NumDomains-1:0]            node_hold_tx_ready;
bit           [NumDomains-1:0]            tx_hold;
logic         [NumDomains-1:0]            ep_rst_n;
logic         [NumDomains-1:0]            link_ep_wr_valid;
logic         [NumDomains-1:0]            link_ep_wr_last;
logic         [NumDomains-1:0]            link_ep_wr_group;
logic         [  RegAddrW-1:0]            link_ep_wr_addr     [NumDomains];
logic         [     RingW-1:0]            link_ep_wr_data     [NumDomains];
resp_code_e                               ep_link_wr_code     [NumDomains];
logic         [NumDomains-1:0]            link_ep_rd_valid;
logic         [  RegAddrW-1:0]            link_ep_rd_addr     [NumDomains];
logic         [           2:0]            link_ep_rd_len      [NumDomains];
logic         [MaxReadLen-1:0][RingW-1:0] ep_link_rd_data     [NumDomains];
resp_code_e                               ep_link_rd_code     [NumDomains];
status_word_t                             ep_link_status      [NumDomains];
logic         [NumDomains-1:0]            ep_link_status_req_p;


for (genvar d = 0; d < NumDomains; d++) begin : g_domain
  assign ep_rst_n[d] = rst_n & dom_pwr_on[d];

  jlb_snet_node #(
      .NodeId(NodeW'(d))
  ) u_node (
      .clk             (clk),
      .rst_n           (rst_n),
      .dom_pwr_on      (dom_pwr_on[d]),
      .ring_in_flit    (link_out[d]),
      .ring_out_flit   (link_raw[d+1]),
      .node_ep_rx_flit (node_ep_rx_flit[d]),
      .ep_node_tx_flit (hold_node_tx_flit[d]),
      .node_ep_tx_ready(node_hold_tx_ready[d])
  );

  // Transmit hold, set by a test to keep the endpoint's packets off the ring.
  // It closes only between packets, so the node never sees a packet cut short.
  logic tx_open_q;
  logic tx_closed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_open_q <= 1'b0;
    else if (node_ep_tx_ready[d] && ep_node_tx_flit[d].valid) tx_open_q <= !ep_node_tx_flit[d].eop;
  end

  assign tx_closed = tx_hold[d] && !tx_open_q;
  assign hold_node_tx_flit[d] = tx_closed ? '0 : ep_node_tx_flit[d];
  assign node_ep_tx_ready[d] = node_hold_tx_ready[d] && !tx_closed;

  jlb_ep_link u_link (
      .clk                 (clk),
      .rst_n               (ep_rst_n[d]),
      .ep_id               (NodeW'(d)),
      .node_ep_rx_flit     (node_ep_rx_flit[d]),
      .ep_node_tx_flit     (ep_node_tx_flit[d]),
      .node_ep_tx_ready    (node_ep_tx_ready[d]),
      .link_ep_wr_valid    (link_ep_wr_valid[d]),
      .link_ep_wr_last     (link_ep_wr_last[d]),
      .link_ep_wr_group    (link_ep_wr_group[d]),
      .link_ep_wr_addr     (link_ep_wr_addr[d]),
      .link_ep_wr_data     (link_ep_wr_data[d]),
      .ep_link_wr_code     (ep_link_wr_code[d]),
      .link_ep_rd_valid    (link_ep_rd_valid[d]),
      .link_ep_rd_addr     (link_ep_rd_addr[d]),
      .link_ep_rd_len      (link_ep_rd_len[d]),
      .ep_link_rd_data     (ep_link_rd_data[d]),
      .ep_link_rd_code     (ep_link_rd_code[d]),
      .ep_link_status      (ep_link_status[d]),
      .ep_link_status_req_p(ep_link_status_req_p[d])
  );
end
