// ============================================================================
// sw_axi_rd_path_tb.sv : flat-port top of the AXI5 NI read path
// ============================================================================

module sw_axi_rd_path_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned MX         = 4,
    parameter int unsigned MY         = 4,
    parameter int unsigned MZ         = 4,
    parameter int unsigned NODE_LSB   = NODE_LSB_DEFAULT,
    parameter int unsigned RD_RECORDS = RD_RECORDS_DEFAULT,
    parameter int unsigned RD_TAGS    = RD_TAGS_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [           3:0] s_axi_arregion,
    input  logic                  s_axi_artrace,
    input  logic                  s_axi_aridunq,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rtrace,
    output logic                  s_axi_ridunq,
    output logic                  req_valid,
    input  logic                  req_ready,
    output logic [AXI_DATA_W-1:0] req_data,
    output logic                  req_last,
    output logic [   COORD_W-1:0] req_node,
    output logic                  req_class,
    output logic [ PKT_LEN_W-1:0] req_len,
    input  logic                  rsp_valid,
    input  logic [AXI_DATA_W-1:0] rsp_data,
    input  logic                  rsp_last,
    input  logic [   COORD_W-1:0] rsp_node,
    output logic                  err_req_valid,
    output logic [           1:0] err_req_kind,
    output logic [  AXI_ID_W-1:0] err_req_id,
    output logic [AXI_ADDR_W-1:0] err_req_addr,
    output logic                  err_rsp_valid,
    output logic [           1:0] err_rsp_kind,
    output logic [  AXI_ID_W-1:0] err_rsp_id,
    output logic [AXI_ADDR_W-1:0] err_rsp_addr,
    output logic                  err_write,
    output logic [           4:0] records_used,
    output logic [           5:0] tags_used
);

  // Hold the unit in reset from time zero until the testbench's reset is
  // seen, because a random start state may leave rst_ni high before that
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign unit_rst_n = rst_ni & reset_seen;

  sw_axi_beat_t req_beat;
  sw_axi_beat_t rsp_beat;
  sw_axi_err_t  err_req;
  sw_axi_err_t  err_rsp;

  assign rsp_beat.data      = rsp_data;
  assign rsp_beat.last      = rsp_last;
  assign rsp_beat.node      = sw_coord_t'(rsp_node);
  assign rsp_beat.msg_class = CLASS_RSP;

  assign req_data           = req_beat.data;
  assign req_last           = req_beat.last;
  assign req_node           = req_beat.node;
  assign req_class          = req_beat.msg_class;

  assign err_req_valid      = err_req.valid;
  assign err_req_kind       = err_req.kind;
  assign err_req_id         = err_req.id;
  assign err_req_addr       = err_req.addr;
  assign err_rsp_valid      = err_rsp.valid;
  assign err_rsp_kind       = err_rsp.kind;
  assign err_rsp_id         = err_rsp.id;
  assign err_rsp_addr       = err_rsp.addr;
  assign err_write          = err_req.write | err_rsp.write;

  sw_axi_rd_path #(
      .MX        (MX),
      .MY        (MY),
      .MZ        (MZ),
      .NODE_LSB  (NODE_LSB),
      .RD_RECORDS(RD_RECORDS),
      .RD_TAGS   (RD_TAGS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .s_axi_arvalid_i (s_axi_arvalid),
      .s_axi_arready_o (s_axi_arready),
      .s_axi_arid_i    (s_axi_arid),
      .s_axi_araddr_i  (s_axi_araddr),
      .s_axi_arlen_i   (s_axi_arlen),
      .s_axi_arsize_i  (s_axi_arsize),
      .s_axi_arburst_i (s_axi_arburst),
      .s_axi_arlock_i  (s_axi_arlock),
      .s_axi_arcache_i (s_axi_arcache),
      .s_axi_arprot_i  (s_axi_arprot),
      .s_axi_arqos_i   (s_axi_arqos),
      .s_axi_arregion_i(s_axi_arregion),
      .s_axi_artrace_i (s_axi_artrace),
      .s_axi_aridunq_i (s_axi_aridunq),
      .s_axi_rvalid_o  (s_axi_rvalid),
      .s_axi_rready_i  (s_axi_rready),
      .s_axi_rid_o     (s_axi_rid),
      .s_axi_rdata_o   (s_axi_rdata),
      .s_axi_rresp_o   (s_axi_rresp),
      .s_axi_rlast_o   (s_axi_rlast),
      .s_axi_rtrace_o  (s_axi_rtrace),
      .s_axi_ridunq_o  (s_axi_ridunq),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready),
      .req_beat_o      (req_beat),
      .req_len_o       (req_len),
      .rsp_valid_i     (rsp_valid),
      .rsp_beat_i      (rsp_beat),
      .err_req_o       (err_req),
      .err_rsp_o       (err_rsp),
      .records_used_o  (records_used),
      .tags_used_o     (tags_used)
  );

endmodule
