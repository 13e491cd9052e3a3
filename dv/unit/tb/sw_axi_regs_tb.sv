// ============================================================================
// sw_axi_regs_tb.sv : AXI5 NI register block with flat report ports
// ============================================================================

// The APB signals carry the prefix apb_ and no direction suffix, so that the
// APB master of the testbench finds them by name.
module sw_axi_regs_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic [         APB_ADDR_W-1:0] apb_paddr,
    input  logic [         APB_DATA_W-1:0] apb_pwdata,
    input  logic [                    3:0] apb_pstrb,
    input  logic [                    2:0] apb_pprot,
    output logic [         APB_DATA_W-1:0] apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr,
    output logic                           irq_o,
    input  logic [$bits(sw_axi_err_t)-1:0] rd_err_req_i,
    input  logic [$bits(sw_axi_err_t)-1:0] rd_err_rsp_i,
    input  logic [$bits(sw_axi_err_t)-1:0] wr_err_req_i,
    input  logic [$bits(sw_axi_err_t)-1:0] wr_err_rsp_i,
    input  logic [                    4:0] rd_records_used_i,
    input  logic [                    4:0] wr_records_used_i,
    input  logic [                    5:0] rd_tags_used_i,
    input  logic [                    5:0] wr_tags_used_i,
    input  logic [                    4:0] cpl_entries_used_i
);

  // Hold the unit in reset until the testbench's reset is seen, because a
  // random start state may leave rst_ni high before that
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

  sw_axi_err_t rd_err_req;
  sw_axi_err_t rd_err_rsp;
  sw_axi_err_t wr_err_req;
  sw_axi_err_t wr_err_rsp;

  assign rd_err_req = sw_axi_err_t'(rd_err_req_i);
  assign rd_err_rsp = sw_axi_err_t'(rd_err_rsp_i);
  assign wr_err_req = sw_axi_err_t'(wr_err_req_i);
  assign wr_err_rsp = sw_axi_err_t'(wr_err_rsp_i);

  sw_axi_regs u_dut (
      .clk_i             (clk_i),
      .rst_ni            (unit_rst_n),
      .psel_i            (apb_psel),
      .penable_i         (apb_penable),
      .pwrite_i          (apb_pwrite),
      .paddr_i           (apb_paddr),
      .pwdata_i          (apb_pwdata),
      .pstrb_i           (apb_pstrb),
      .pprot_i           (apb_pprot),
      .prdata_o          (apb_prdata),
      .pready_o          (apb_pready),
      .pslverr_o         (apb_pslverr),
      .irq_o             (irq_o),
      .rd_err_req_i      (rd_err_req),
      .rd_err_rsp_i      (rd_err_rsp),
      .wr_err_req_i      (wr_err_req),
      .wr_err_rsp_i      (wr_err_rsp),
      .rd_records_used_i (rd_records_used_i),
      .wr_records_used_i (wr_records_used_i),
      .rd_tags_used_i    (rd_tags_used_i),
      .wr_tags_used_i    (wr_tags_used_i),
      .cpl_entries_used_i(cpl_entries_used_i)
  );

endmodule
