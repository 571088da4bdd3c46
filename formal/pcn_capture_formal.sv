// =============================================================================
// pcn_capture_formal.sv : capture buffer proof top
// =============================================================================

module pcn_capture_formal
  import pcn_pkg::*;
#(
  localparam int SearchPorts = 4
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           sleep_i,
  input logic                           write_en_i,
  input logic                           rf_valid_i,
  input pcn_raw_vec_t                   rf_sample_i,
  input logic         [1:0]             listen_ant_i,
  input logic         [SearchPorts-1:0] search_req_valid_i,
  input pcn_cap_req_t [SearchPorts-1:0] search_req_i,
  input logic                           reader_req_valid_i,
  input pcn_cap_req_t                   reader_req_i
);

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always @* begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  logic              [TimeWidth-1:0]   sample_count;
  logic              [TimeWidth-1:0]   written_count;
  logic                                listen_old_valid;
  pcn_raw_t                            listen_old;
  logic                                listen_old_missing;
  logic              [TimeWidth-1:0]   listen_old_index;
  logic              [SearchPorts-1:0] search_req_ready;
  logic              [SearchPorts-1:0] search_rsp_valid;
  pcn_cap_pair_rsp_t [SearchPorts-1:0] search_rsp;
  logic                                reader_req_ready;
  logic                                reader_rsp_valid;
  pcn_cap_rsp_t                        reader_rsp;

  pcn_capture u_capture (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .sleep_i           (sleep_i),
    .write_en_i        (write_en_i),
    .rf_valid_i        (rf_valid_i),
    .rf_sample_i       (rf_sample_i),
    .listen_ant_i      (listen_ant_i),
    .sample_count_o    (sample_count),
    .written_count_o   (written_count),
    .listen_old_valid_o(listen_old_valid),
    .listen_old_o        (listen_old),
    .listen_old_missing_o(listen_old_missing),
    .listen_old_index_o  (listen_old_index),
    .search_req_valid_i(search_req_valid_i),
    .search_req_i      (search_req_i),
    .search_req_ready_o(search_req_ready),
    .search_rsp_valid_o(search_rsp_valid),
    .search_rsp_o      (search_rsp),
    .reader_req_valid_i(reader_req_valid_i),
    .reader_req_i      (reader_req_i),
    .reader_req_ready_o(reader_req_ready),
    .reader_rsp_valid_o(reader_rsp_valid),
    .reader_rsp_o      (reader_rsp)
  );

endmodule
