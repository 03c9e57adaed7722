// ============================================================================
// tb_cluster_scan_en_slow.sv
// Cluster bench with a slow scan enable tree
// ============================================================================

module tb_cluster_scan_en_slow;

  tb_cluster #(.ScanEnOneCycle(1'b0)) u_bench ();

endmodule
