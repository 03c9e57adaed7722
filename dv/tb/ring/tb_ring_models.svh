// =============================================================================
// tb_ring_models.svh
// Register models behind the endpoint links
// =============================================================================

// Included after tb_ring_nodes.svh

for (genvar d = 0; d < NumDomains; d++) begin : g_regs
  tb_ring_regs #(
      .DomainId(d)
  ) u_regs (
      .clk                 (clk),
      .link_ep_wr_valid    (link_ep_wr_valid[d]),
      .link_ep_wr_last     (link_ep_wr_last[d]),
      .link_ep_wr_addr     (link_ep_wr_addr[d]),
      .link_ep_wr_data     (link_ep_wr_data[d]),
      .ep_link_wr_code     (ep_link_wr_code[d]),
      .link_ep_rd_valid    (link_ep_rd_valid[d]),
      .link_ep_rd_addr     (link_ep_rd_addr[d]),
      .link_ep_rd_len      (link_ep_rd_len[d]),
      .ep_link_rd_data     (ep_link_rd_data[d]),
      .ep_link_rd_code     (ep_link_rd_code[d]),
      .ep_link_status      (ep_link_status[d]),
      .ep_link_status_req_p(ep_link_status_req_p[d]),
      .status_period       (status_period)
  );
end
