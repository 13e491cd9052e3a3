// ============================================================================
// sw_axi_port_tb.sv : node port with flat source and node ports
// ============================================================================

module sw_axi_port_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  node_tx_tvalid_o,
    input  logic                  node_tx_tready_i,
    output logic [AXI_DATA_W-1:0] node_tx_tdata_o,
    output logic                  node_tx_tlast_o,
    output logic [   COORD_W-1:0] node_tx_tdest_o,
    output logic                  node_tx_tuser_o,
    input  logic [   SPACE_W-1:0] space0_i,
    input  logic [   SPACE_W-1:0] space1_i,
    input  logic                  rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_last_i,
    input  logic [   COORD_W-1:0] rd_node_i,
    input  logic [ PKT_LEN_W-1:0] rd_len_i,
    input  logic                  wr_valid_i,
    output logic                  wr_ready_o,
    input  logic [AXI_DATA_W-1:0] wr_data_i,
    input  logic                  wr_last_i,
    input  logic [   COORD_W-1:0] wr_node_i,
    input  logic [ PKT_LEN_W-1:0] wr_len_i,
    input  logic                  cpl_valid_i,
    output logic                  cpl_ready_o,
    input  logic [AXI_DATA_W-1:0] cpl_data_i,
    input  logic                  cpl_last_i,
    input  logic [   COORD_W-1:0] cpl_node_i,
    input  logic [ PKT_LEN_W-1:0] cpl_len_i
);

  // --------------------------------------------------------------------------
  // Beats of the three sources
  // --------------------------------------------------------------------------
  sw_axi_beat_t rd_beat;
  sw_axi_beat_t wr_beat;
  sw_axi_beat_t cpl_beat;

  assign rd_beat  = '{data: rd_data_i, last: rd_last_i, node: rd_node_i, msg_class: CLASS_REQ};
  assign wr_beat  = '{data: wr_data_i, last: wr_last_i, node: wr_node_i, msg_class: CLASS_REQ};
  assign cpl_beat = '{data: cpl_data_i, last: cpl_last_i, node: cpl_node_i, msg_class: CLASS_RSP};

  // --------------------------------------------------------------------------
  // Port, egress idle
  // --------------------------------------------------------------------------
  logic                                        rx_tready;
  logic         [NUM_CLASSES-1:0]              rx_class_ready;
  logic                                        rd_rsp_valid;
  sw_axi_beat_t                                rd_rsp_beat;
  logic                                        wr_rsp_valid;
  sw_axi_beat_t                                wr_rsp_beat;
  logic                                        cpl_req_valid;
  sw_axi_beat_t                                cpl_req_beat;
  logic         [NUM_CLASSES-1:0][SPACE_W-1:0] space;

  assign space[CLASS_REQ] = space0_i;
  assign space[CLASS_RSP] = space1_i;

  sw_axi_port u_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .node_tx_tvalid_o     (node_tx_tvalid_o),
      .node_tx_tready_i     (node_tx_tready_i),
      .node_tx_tdata_o      (node_tx_tdata_o),
      .node_tx_tlast_o      (node_tx_tlast_o),
      .node_tx_tdest_o      (node_tx_tdest_o),
      .node_tx_tuser_o      (node_tx_tuser_o),
      .node_tx_space_i      (space),
      .node_rx_tvalid_i     (1'b0),
      .node_rx_tready_o     (rx_tready),
      .node_rx_tdata_i      ('0),
      .node_rx_tlast_i      (1'b0),
      .node_rx_tid_i        ('0),
      .node_rx_tuser_i      (1'b0),
      .node_rx_class_ready_o(rx_class_ready),
      .rd_req_valid_i       (rd_valid_i),
      .rd_req_ready_o       (rd_ready_o),
      .rd_req_beat_i        (rd_beat),
      .rd_req_len_i         (rd_len_i),
      .wr_req_valid_i       (wr_valid_i),
      .wr_req_ready_o       (wr_ready_o),
      .wr_req_beat_i        (wr_beat),
      .wr_req_len_i         (wr_len_i),
      .cpl_rsp_valid_i      (cpl_valid_i),
      .cpl_rsp_ready_o      (cpl_ready_o),
      .cpl_rsp_beat_i       (cpl_beat),
      .cpl_rsp_len_i        (cpl_len_i),
      .rd_rsp_valid_o       (rd_rsp_valid),
      .rd_rsp_beat_o        (rd_rsp_beat),
      .wr_rsp_valid_o       (wr_rsp_valid),
      .wr_rsp_beat_o        (wr_rsp_beat),
      .cpl_req_valid_o      (cpl_req_valid),
      .cpl_req_beat_o       (cpl_req_beat),
      .cpl_class0_ready_i   (1'b1)
  );

endmodule
