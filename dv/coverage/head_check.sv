// ============================================================================
// head_check.sv : proof that a head never waits for node TREADY
// ============================================================================

module sw_axi_head_check
  import sw_pkg::*;
  import sw_axi_pkg::*;
(
    input logic clk_i,

    // Separate resets of the node and the tile
    input logic node_rst_ni,
    input logic tile_rst_ni,

    // Node side, free
    input sw_coord_t      node_coord_i,
    input sw_credit_t     inj_credit_i,
    input sw_state_word_t state_i,
    input logic           start_ok_i,

    // Sources of the port, free within their packet lengths
    input logic                         rd_req_valid_i,
    input sw_axi_beat_t                 rd_req_beat_i,
    input logic         [PKT_LEN_W-1:0] rd_req_len_i,
    input logic                         wr_req_valid_i,
    input sw_axi_beat_t                 wr_req_beat_i,
    input logic         [PKT_LEN_W-1:0] wr_req_len_i,
    input logic                         cpl_rsp_valid_i,
    input sw_axi_beat_t                 cpl_rsp_beat_i,
    input logic         [PKT_LEN_W-1:0] cpl_rsp_len_i,

    // Egress side, free
    input logic                  node_rx_tvalid_i,
    input logic [AXI_DATA_W-1:0] node_rx_tdata_i,
    input logic                  node_rx_tlast_i,
    input logic [   COORD_W-1:0] node_rx_tid_i,
    input logic                  node_rx_tuser_i,
    input logic                  cpl_class0_ready_i
);

  // --------------------------------------------------------------------------
  // Node ingress wired to the port as in the mesh
  // --------------------------------------------------------------------------
  logic                                    tx_tvalid;
  logic                                    tx_tready;
  logic     [ AXI_DATA_W-1:0]              tx_tdata;
  logic                                    tx_tlast;
  logic     [    COORD_W-1:0]              tx_tdest;
  logic                                    tx_tuser;
  logic     [NUM_CLASSES-1:0][SPACE_W-1:0] tx_space;

  sw_flit_t                                inj_flit;
  logic                                    charge;
  logic     [ NUM_EPOCHS-1:0]              idle;
  logic                                    epoch;
  logic                                    err_runt;
  logic                                    err_long;
  logic                                    err_dest;

  sw_ni_ingress #(
      .MX(2),
      .MY(2),
      .MZ(2)
  ) u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (node_rst_ni),
      .node_coord_i   (node_coord_i),
      .s_axis_tvalid_i(tx_tvalid),
      .s_axis_tready_o(tx_tready),
      .s_axis_tdata_i (tx_tdata),
      .s_axis_tlast_i (tx_tlast),
      .s_axis_tdest_i (tx_tdest),
      .s_axis_tuser_i (tx_tuser),
      .inj_flit_o     (inj_flit),
      .inj_credit_i   (inj_credit_i),
      .state_i        (state_i),
      .start_ok_i     (start_ok_i),
      .charge_o       (charge),
      .idle_o         (idle),
      .space_o        (tx_space),
      .epoch_o        (epoch),
      .err_runt_o     (err_runt),
      .err_long_o     (err_long),
      .err_dest_o     (err_dest)
  );

  logic                           rd_req_ready;
  logic                           wr_req_ready;
  logic                           cpl_rsp_ready;
  logic                           rx_tready;
  logic         [NUM_CLASSES-1:0] rx_class_ready;
  logic                           rd_rsp_valid;
  sw_axi_beat_t                   rd_rsp_beat;
  logic                           wr_rsp_valid;
  sw_axi_beat_t                   wr_rsp_beat;
  logic                           cpl_req_valid;
  sw_axi_beat_t                   cpl_req_beat;

  sw_axi_port u_port (
      .clk_i                (clk_i),
      .rst_ni               (tile_rst_ni),
      .node_tx_tvalid_o     (tx_tvalid),
      .node_tx_tready_i     (tx_tready),
      .node_tx_tdata_o      (tx_tdata),
      .node_tx_tlast_o      (tx_tlast),
      .node_tx_tdest_o      (tx_tdest),
      .node_tx_tuser_o      (tx_tuser),
      .node_tx_space_i      (tx_space),
      .node_rx_tvalid_i     (node_rx_tvalid_i),
      .node_rx_tready_o     (rx_tready),
      .node_rx_tdata_i      (node_rx_tdata_i),
      .node_rx_tlast_i      (node_rx_tlast_i),
      .node_rx_tid_i        (node_rx_tid_i),
      .node_rx_tuser_i      (node_rx_tuser_i),
      .node_rx_class_ready_o(rx_class_ready),
      .rd_req_valid_i       (rd_req_valid_i),
      .rd_req_ready_o       (rd_req_ready),
      .rd_req_beat_i        (rd_req_beat_i),
      .rd_req_len_i         (rd_req_len_i),
      .wr_req_valid_i       (wr_req_valid_i),
      .wr_req_ready_o       (wr_req_ready),
      .wr_req_beat_i        (wr_req_beat_i),
      .wr_req_len_i         (wr_req_len_i),
      .cpl_rsp_valid_i      (cpl_rsp_valid_i),
      .cpl_rsp_ready_o      (cpl_rsp_ready),
      .cpl_rsp_beat_i       (cpl_rsp_beat_i),
      .cpl_rsp_len_i        (cpl_rsp_len_i),
      .rd_rsp_valid_o       (rd_rsp_valid),
      .rd_rsp_beat_o        (rd_rsp_beat),
      .wr_rsp_valid_o       (wr_rsp_valid),
      .wr_rsp_beat_o        (wr_rsp_beat),
      .cpl_req_valid_o      (cpl_req_valid),
      .cpl_req_beat_o       (cpl_req_beat),
      .cpl_class0_ready_i   (cpl_class0_ready_i)
  );

  // --------------------------------------------------------------------------
  // Assumptions
  // --------------------------------------------------------------------------
  // The packet lengths are those that the port's a_len_range checks in
  // simulation. Everything else is free, the credits and the state word
  // included, so the proof holds for any traffic in the router.
  logic first_cycle = 1'b1;

  function automatic bit len_ok(logic [PKT_LEN_W-1:0] len);
    return len >= PKT_LEN_W'(PKT_MIN_FLITS) && len <= PKT_LEN_W'(PKT_MAX_FLITS);
  endfunction

  always @(posedge clk_i) begin
    first_cycle <= 1'b0;
    if (first_cycle) assume (!node_rst_ni && !tile_rst_ni);
    if (rd_req_valid_i) assume (len_ok(rd_req_len_i));
    if (wr_req_valid_i) assume (len_ok(wr_req_len_i));
    if (cpl_rsp_valid_i) assume (len_ok(cpl_rsp_len_i));
  end

endmodule

// ----------------------------------------------------------------------------
// Condition of the cover point c_tx_head_waits
// ----------------------------------------------------------------------------
module sw_axi_port_head_check (
    input logic clk_i,
    input logic rst_ni,
    input logic locked_q,
    input logic node_tx_tvalid_o,
    input logic node_tx_tready_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(!locked_q && node_tx_tvalid_o && !node_tx_tready_i));
    end
  end

endmodule

bind sw_axi_port sw_axi_port_head_check u_head_check (.*);
