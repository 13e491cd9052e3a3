// ============================================================================
// sw_node_tb.sv : cocotb testbench top of one node
// ============================================================================

module sw_node_tb
  import sw_pkg::*;
#(
    parameter  int unsigned MX            = 2,
    parameter  int unsigned MY            = 2,
    parameter  int unsigned MZ            = 2,
    parameter  bit          THERMAL_EN    = THERMAL_EN_DEFAULT,
    parameter  bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT,
    parameter  int unsigned NODE_X        = 1,
    parameter  int unsigned NODE_Y        = 0,
    parameter  int unsigned NODE_Z        = 0,
    localparam int unsigned SB_W          = $bits(sw_sb_link_t)
) (
    input logic clk_i,
    input logic rst_ni
);

  // --------------------------------------------------------------------------
  // Local ports
  // --------------------------------------------------------------------------
  logic                                       s_axis_tvalid;
  logic                                       s_axis_tready;
  logic        [FLIT_DATA_W-1:0]              s_axis_tdata;
  logic                                       s_axis_tlast;
  logic        [    COORD_W-1:0]              s_axis_tdest;
  logic        [            0:0]              s_axis_tuser;

  logic                                       m_axis_tvalid;
  logic                                       m_axis_tready;
  logic        [FLIT_DATA_W-1:0]              m_axis_tdata;
  logic                                       m_axis_tlast;
  logic        [    COORD_W-1:0]              m_axis_tid;
  logic        [            0:0]              m_axis_tuser;

  // Class ready starts high, the release 1.0 behavior
  logic        [NUM_CLASSES-1:0][SPACE_W-1:0] s_axis_space;
  logic        [NUM_CLASSES-1:0]              m_axis_class_ready = '1;

  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic        [ APB_ADDR_W-1:0]              paddr;
  logic        [ APB_DATA_W-1:0]              pwdata;
  logic        [            3:0]              pstrb;
  logic        [            2:0]              pprot;
  logic        [ APB_DATA_W-1:0]              prdata;
  logic                                       pready;
  logic                                       pslverr;

  logic        [     TEMP_W-1:0]              temp_code;
  logic                                       irq;

  // --------------------------------------------------------------------------
  // Links, split into plain fields per port
  // --------------------------------------------------------------------------
  sw_flit_t    [   NUM_DIRS-1:0]              link_flit_in;
  sw_credit_t  [   NUM_DIRS-1:0]              link_credit_out;
  sw_flit_t    [   NUM_DIRS-1:0]              link_flit_out;
  sw_credit_t  [   NUM_DIRS-1:0]              link_credit_in;
  sw_sb_link_t [   NUM_DIRS-1:0]              sb_in;
  sw_sb_link_t [   NUM_DIRS-1:0]              sb_out;

  logic        [   NUM_DIRS-1:0]              mon_flit_valid;
  logic        [   NUM_DIRS-1:0]              mon_credit_valid;

  for (genvar p = 0; p < NUM_DIRS; p++) begin : g_link
    logic                   in_valid;
    logic [       VC_W-1:0] in_vc;
    logic                   in_head;
    logic                   in_tail;
    logic [   HEADER_W-1:0] in_header;
    logic [FLIT_DATA_W-1:0] in_data;

    logic                   out_valid;
    logic [       VC_W-1:0] out_vc;
    logic                   out_head;
    logic                   out_tail;
    logic [   HEADER_W-1:0] out_header;
    logic [FLIT_DATA_W-1:0] out_data;

    logic                   credit_in_valid;
    logic [       VC_W-1:0] credit_in_vc;
    logic                   credit_out_valid;
    logic [       VC_W-1:0] credit_out_vc;

    logic [       SB_W-1:0] sb_in_bits;
    logic [       SB_W-1:0] sb_out_bits;

    assign link_flit_in[p] = {in_valid, in_vc, in_head, in_tail, in_header, in_data};
    assign link_credit_in[p] = {credit_in_valid, credit_in_vc};
    assign sb_in[p] = sb_in_bits;

    assign {out_valid, out_vc, out_head, out_tail, out_header, out_data} = link_flit_out[p];
    assign {credit_out_valid, credit_out_vc} = link_credit_out[p];
    assign sb_out_bits = sb_out[p];

    assign mon_flit_valid[p] = out_valid;
    assign mon_credit_valid[p] = credit_out_valid;
  end

  // --------------------------------------------------------------------------
  // Node under test
  // --------------------------------------------------------------------------
  sw_coord_t node_coord;
  assign node_coord = {2'(NODE_Z), 3'(NODE_Y), 3'(NODE_X)};

  sw_node #(
      .MX           (MX),
      .MY           (MY),
      .MZ           (MZ),
      .THERMAL_EN   (THERMAL_EN),
      .NONMINIMAL_EN(NONMINIMAL_EN)
  ) u_node (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .node_coord_i        (node_coord),
      .link_flit_i         (link_flit_in),
      .link_credit_o       (link_credit_out),
      .link_flit_o         (link_flit_out),
      .link_credit_i       (link_credit_in),
      .sb_i                (sb_in),
      .sb_o                (sb_out),
      .s_axis_tvalid_i     (s_axis_tvalid),
      .s_axis_tready_o     (s_axis_tready),
      .s_axis_tdata_i      (s_axis_tdata),
      .s_axis_tlast_i      (s_axis_tlast),
      .s_axis_tdest_i      (s_axis_tdest),
      .s_axis_tuser_i      (s_axis_tuser),
      .s_axis_space_o      (s_axis_space),
      .m_axis_class_ready_i(m_axis_class_ready),
      .m_axis_tvalid_o     (m_axis_tvalid),
      .m_axis_tready_i     (m_axis_tready),
      .m_axis_tdata_o      (m_axis_tdata),
      .m_axis_tlast_o      (m_axis_tlast),
      .m_axis_tid_o        (m_axis_tid),
      .m_axis_tuser_o      (m_axis_tuser),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .temp_code_i         (temp_code),
      .irq_o               (irq)
  );

endmodule
