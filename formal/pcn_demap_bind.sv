// =============================================================================
// pcn_demap_bind.sv : demapper checker binding
// =============================================================================

bind pcn_demap pcn_demap_check u_demap_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .group_valid_q  (group_valid_q),
  .group_size_q   (group_size_q),
  .pending_count_q(pending_count_q)
);
