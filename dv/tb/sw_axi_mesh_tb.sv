// ============================================================================
// sw_axi_mesh_tb.sv : cocotb testbench top of the mesh with AXI5 tiles
// ============================================================================

`include "sw_assert.svh"

module sw_axi_mesh_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter  int unsigned MX          = 2,
    parameter  int unsigned MY          = 2,
    parameter  int unsigned MZ          = 2,
    parameter  int unsigned NODE_LSB    = NODE_LSB_DEFAULT,
    parameter  int unsigned RD_RECORDS  = RD_RECORDS_DEFAULT,
    parameter  int unsigned WR_RECORDS  = WR_RECORDS_DEFAULT,
    parameter  int unsigned RD_TAGS     = RD_TAGS_DEFAULT,
    parameter  int unsigned WR_TAGS     = WR_TAGS_DEFAULT,
    parameter  int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT,
    localparam int unsigned NUM_NODES   = MX * MY * MZ
) (
    input logic clk_i,
    input logic rst_ni
);

  // --------------------------------------------------------------------------
  // Mesh ports
  // --------------------------------------------------------------------------
  logic [NUM_NODES-1:0]                               mesh_s_axis_tvalid;
  logic [NUM_NODES-1:0]                               mesh_s_axis_tready;
  logic [NUM_NODES-1:0][FLIT_DATA_W-1:0]              mesh_s_axis_tdata;
  logic [NUM_NODES-1:0]                               mesh_s_axis_tlast;
  logic [NUM_NODES-1:0][    COORD_W-1:0]              mesh_s_axis_tdest;
  logic [NUM_NODES-1:0][            0:0]              mesh_s_axis_tuser;
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0][SPACE_W-1:0] mesh_s_axis_space;

  logic [NUM_NODES-1:0]                               mesh_m_axis_tvalid;
  logic [NUM_NODES-1:0]                               mesh_m_axis_tready;
  logic [NUM_NODES-1:0][FLIT_DATA_W-1:0]              mesh_m_axis_tdata;
  logic [NUM_NODES-1:0]                               mesh_m_axis_tlast;
  logic [NUM_NODES-1:0][    COORD_W-1:0]              mesh_m_axis_tid;
  logic [NUM_NODES-1:0][            0:0]              mesh_m_axis_tuser;
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0]              mesh_m_axis_class_ready;

  logic [NUM_NODES-1:0][ APB_DATA_W-1:0]              mesh_prdata;
  logic [NUM_NODES-1:0]                               mesh_pready;
  logic [NUM_NODES-1:0]                               mesh_pslverr;
  logic [NUM_NODES-1:0]                               mesh_irq;

  // Temperature code of every node, written by the test
  logic [NUM_NODES-1:0][     TEMP_W-1:0]              temp_code = '0;

  sw_mesh #(
      .MX(MX),
      .MY(MY),
      .MZ(MZ)
  ) u_mesh (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axis_tvalid_i     (mesh_s_axis_tvalid),
      .s_axis_tready_o     (mesh_s_axis_tready),
      .s_axis_tdata_i      (mesh_s_axis_tdata),
      .s_axis_tlast_i      (mesh_s_axis_tlast),
      .s_axis_tdest_i      (mesh_s_axis_tdest),
      .s_axis_tuser_i      (mesh_s_axis_tuser),
      .s_axis_space_o      (mesh_s_axis_space),
      .m_axis_tvalid_o     (mesh_m_axis_tvalid),
      .m_axis_tready_i     (mesh_m_axis_tready),
      .m_axis_tdata_o      (mesh_m_axis_tdata),
      .m_axis_tlast_o      (mesh_m_axis_tlast),
      .m_axis_tid_o        (mesh_m_axis_tid),
      .m_axis_tuser_o      (mesh_m_axis_tuser),
      .m_axis_class_ready_i(mesh_m_axis_class_ready),
      .psel_i              ('0),
      .penable_i           ('0),
      .pwrite_i            ('0),
      .paddr_i             ('0),
      .pwdata_i            ('0),
      .pstrb_i             ('0),
      .pprot_i             ('0),
      .prdata_o            (mesh_prdata),
      .pready_o            (mesh_pready),
      .pslverr_o           (mesh_pslverr),
      .temp_code_i         (temp_code),
      .irq_o               (mesh_irq)
  );

  // --------------------------------------------------------------------------
  // Tile reset
  // --------------------------------------------------------------------------
  // The mesh releases its reset through its own two-stage synchronizer. The
  // tiles take an identical one, so both leave reset in the same cycle.
  logic tile_rst_n;

  sw_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(tile_rst_n)
  );

  // --------------------------------------------------------------------------
  // Tiles, one network interface per node
  // --------------------------------------------------------------------------
  // Testbench variables start at zero and are then driven by cocotb only.
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_tile
    // Subordinate port
    logic                  s_axi_awvalid = 1'b0;
    logic                  s_axi_awready;
    logic [  AXI_ID_W-1:0] s_axi_awid = '0;
    logic [AXI_ADDR_W-1:0] s_axi_awaddr = '0;
    logic [ AXI_LEN_W-1:0] s_axi_awlen = '0;
    logic [AXI_SIZE_W-1:0] s_axi_awsize = '0;
    logic [           1:0] s_axi_awburst = '0;
    logic                  s_axi_awlock = 1'b0;
    logic [           3:0] s_axi_awcache = '0;
    logic [           2:0] s_axi_awprot = '0;
    logic [           3:0] s_axi_awqos = '0;
    logic [           3:0] s_axi_awregion = '0;
    logic                  s_axi_awtrace = 1'b0;
    logic                  s_axi_awidunq = 1'b0;
    logic                  s_axi_awakeup = 1'b0;

    logic                  s_axi_wvalid = 1'b0;
    logic                  s_axi_wready;
    logic [AXI_DATA_W-1:0] s_axi_wdata = '0;
    logic [AXI_STRB_W-1:0] s_axi_wstrb = '0;
    logic                  s_axi_wlast = 1'b0;
    logic                  s_axi_wtrace = 1'b0;

    logic                  s_axi_bvalid;
    logic                  s_axi_bready = 1'b0;
    logic [  AXI_ID_W-1:0] s_axi_bid;
    logic [           1:0] s_axi_bresp;
    logic                  s_axi_btrace;
    logic                  s_axi_bidunq;

    logic                  s_axi_arvalid = 1'b0;
    logic                  s_axi_arready;
    logic [  AXI_ID_W-1:0] s_axi_arid = '0;
    logic [AXI_ADDR_W-1:0] s_axi_araddr = '0;
    logic [ AXI_LEN_W-1:0] s_axi_arlen = '0;
    logic [AXI_SIZE_W-1:0] s_axi_arsize = '0;
    logic [           1:0] s_axi_arburst = '0;
    logic                  s_axi_arlock = 1'b0;
    logic [           3:0] s_axi_arcache = '0;
    logic [           2:0] s_axi_arprot = '0;
    logic [           3:0] s_axi_arqos = '0;
    logic [           3:0] s_axi_arregion = '0;
    logic                  s_axi_artrace = 1'b0;
    logic                  s_axi_aridunq = 1'b0;

    logic                  s_axi_rvalid;
    logic                  s_axi_rready = 1'b0;
    logic [  AXI_ID_W-1:0] s_axi_rid;
    logic [AXI_DATA_W-1:0] s_axi_rdata;
    logic [           1:0] s_axi_rresp;
    logic                  s_axi_rlast;
    logic                  s_axi_rtrace;
    logic                  s_axi_ridunq;

    // Manager port
    logic                  m_axi_awvalid;
    logic                  m_axi_awready = 1'b0;
    logic [  CPL_ID_W-1:0] m_axi_awid;
    logic [AXI_ADDR_W-1:0] m_axi_awaddr;
    logic [ AXI_LEN_W-1:0] m_axi_awlen;
    logic [AXI_SIZE_W-1:0] m_axi_awsize;
    logic [           1:0] m_axi_awburst;
    logic                  m_axi_awlock;
    logic [           3:0] m_axi_awcache;
    logic [           2:0] m_axi_awprot;
    logic [           3:0] m_axi_awqos;
    logic [           3:0] m_axi_awregion;
    logic                  m_axi_awtrace;
    logic                  m_axi_awidunq;
    logic                  m_axi_awakeup;

    logic                  m_axi_wvalid;
    logic                  m_axi_wready = 1'b0;
    logic [AXI_DATA_W-1:0] m_axi_wdata;
    logic [AXI_STRB_W-1:0] m_axi_wstrb;
    logic                  m_axi_wlast;
    logic                  m_axi_wtrace;

    logic                  m_axi_bvalid = 1'b0;
    logic                  m_axi_bready;
    logic [  CPL_ID_W-1:0] m_axi_bid = '0;
    logic [           1:0] m_axi_bresp = '0;
    logic                  m_axi_btrace = 1'b0;
    logic                  m_axi_bidunq = 1'b0;

    logic                  m_axi_arvalid;
    logic                  m_axi_arready = 1'b0;
    logic [  CPL_ID_W-1:0] m_axi_arid;
    logic [AXI_ADDR_W-1:0] m_axi_araddr;
    logic [ AXI_LEN_W-1:0] m_axi_arlen;
    logic [AXI_SIZE_W-1:0] m_axi_arsize;
    logic [           1:0] m_axi_arburst;
    logic                  m_axi_arlock;
    logic [           3:0] m_axi_arcache;
    logic [           2:0] m_axi_arprot;
    logic [           3:0] m_axi_arqos;
    logic [           3:0] m_axi_arregion;
    logic                  m_axi_artrace;
    logic                  m_axi_aridunq;

    logic                  m_axi_rvalid = 1'b0;
    logic                  m_axi_rready;
    logic [  CPL_ID_W-1:0] m_axi_rid = '0;
    logic [AXI_DATA_W-1:0] m_axi_rdata = '0;
    logic [           1:0] m_axi_rresp = '0;
    logic                  m_axi_rlast = 1'b0;
    logic                  m_axi_rtrace = 1'b0;
    logic                  m_axi_ridunq = 1'b0;

    // Register port
    logic                  ni_psel = 1'b0;
    logic                  ni_penable = 1'b0;
    logic                  ni_pwrite = 1'b0;
    logic [APB_ADDR_W-1:0] ni_paddr = '0;
    logic [APB_DATA_W-1:0] ni_pwdata = '0;
    logic [           3:0] ni_pstrb = '0;
    logic [           2:0] ni_pprot = '0;
    logic [APB_DATA_W-1:0] ni_prdata;
    logic                  ni_pready;
    logic                  ni_pslverr;
    logic                  ni_irq;

    // Test-only controls at the node ports, transparent at their start values
    logic [   SPACE_W-1:0] tx_space_limit = '1;
    logic                  rx_inject = 1'b0;
    logic                  rx_tvalid = 1'b0;
    logic [AXI_DATA_W-1:0] rx_tdata = '0;
    logic                  rx_tlast = 1'b0;
    logic [   COORD_W-1:0] rx_tid = '0;
    logic                  rx_tuser = 1'b0;

    logic [   SPACE_W-1:0] request_space;
    logic                  ni_rx_tvalid;
    logic                  ni_rx_tready;
    logic [AXI_DATA_W-1:0] ni_rx_tdata;
    logic                  ni_rx_tlast;
    logic [   COORD_W-1:0] ni_rx_tid;
    logic                  ni_rx_tuser;

    // The class 0 space seen by the interface can be capped below the node's
    // own. A lower figure only delays requests, so the node never overflows.
    assign request_space = mesh_s_axis_space[n][CLASS_REQ] > tx_space_limit ?
        tx_space_limit : mesh_s_axis_space[n][CLASS_REQ];

    // While rx_inject is set the testbench drives the egress and the node's
    // own egress is held, so no beat of the fabric is lost.
    assign ni_rx_tvalid = rx_inject ? rx_tvalid : mesh_m_axis_tvalid[n];
    assign ni_rx_tdata = rx_inject ? rx_tdata : mesh_m_axis_tdata[n];
    assign ni_rx_tlast = rx_inject ? rx_tlast : mesh_m_axis_tlast[n];
    assign ni_rx_tid = rx_inject ? rx_tid : mesh_m_axis_tid[n];
    assign ni_rx_tuser = rx_inject ? rx_tuser : mesh_m_axis_tuser[n];
    assign mesh_m_axis_tready[n] = rx_inject ? 1'b0 : ni_rx_tready;

    // Responses made by the testbench may match no tag on purpose, so the
    // interface's own matched-response checks are off while it drives.
    always @(rx_inject) begin
      if (rx_inject) begin
        $assertoff(0, u_ni.u_rd_path.u_ret.a_rsp_matched, u_ni.u_wr_path.u_ret.a_rsp_matched);
      end else begin
        $asserton(0, u_ni.u_rd_path.u_ret.a_rsp_matched, u_ni.u_wr_path.u_ret.a_rsp_matched);
      end
    end

    sw_axi_ni #(
        .MX         (MX),
        .MY         (MY),
        .MZ         (MZ),
        .NODE_LSB   (NODE_LSB),
        .RD_RECORDS (RD_RECORDS),
        .WR_RECORDS (WR_RECORDS),
        .RD_TAGS    (RD_TAGS),
        .WR_TAGS    (WR_TAGS),
        .CPL_ENTRIES(CPL_ENTRIES)
    ) u_ni (
        .clk_i                (clk_i),
        .rst_ni               (tile_rst_n),
        .s_axi_awvalid_i      (s_axi_awvalid),
        .s_axi_awready_o      (s_axi_awready),
        .s_axi_awid_i         (s_axi_awid),
        .s_axi_awaddr_i       (s_axi_awaddr),
        .s_axi_awlen_i        (s_axi_awlen),
        .s_axi_awsize_i       (s_axi_awsize),
        .s_axi_awburst_i      (s_axi_awburst),
        .s_axi_awlock_i       (s_axi_awlock),
        .s_axi_awcache_i      (s_axi_awcache),
        .s_axi_awprot_i       (s_axi_awprot),
        .s_axi_awqos_i        (s_axi_awqos),
        .s_axi_awregion_i     (s_axi_awregion),
        .s_axi_awtrace_i      (s_axi_awtrace),
        .s_axi_awidunq_i      (s_axi_awidunq),
        .s_axi_awakeup_i      (s_axi_awakeup),
        .s_axi_wvalid_i       (s_axi_wvalid),
        .s_axi_wready_o       (s_axi_wready),
        .s_axi_wdata_i        (s_axi_wdata),
        .s_axi_wstrb_i        (s_axi_wstrb),
        .s_axi_wlast_i        (s_axi_wlast),
        .s_axi_wtrace_i       (s_axi_wtrace),
        .s_axi_bvalid_o       (s_axi_bvalid),
        .s_axi_bready_i       (s_axi_bready),
        .s_axi_bid_o          (s_axi_bid),
        .s_axi_bresp_o        (s_axi_bresp),
        .s_axi_btrace_o       (s_axi_btrace),
        .s_axi_bidunq_o       (s_axi_bidunq),
        .s_axi_arvalid_i      (s_axi_arvalid),
        .s_axi_arready_o      (s_axi_arready),
        .s_axi_arid_i         (s_axi_arid),
        .s_axi_araddr_i       (s_axi_araddr),
        .s_axi_arlen_i        (s_axi_arlen),
        .s_axi_arsize_i       (s_axi_arsize),
        .s_axi_arburst_i      (s_axi_arburst),
        .s_axi_arlock_i       (s_axi_arlock),
        .s_axi_arcache_i      (s_axi_arcache),
        .s_axi_arprot_i       (s_axi_arprot),
        .s_axi_arqos_i        (s_axi_arqos),
        .s_axi_arregion_i     (s_axi_arregion),
        .s_axi_artrace_i      (s_axi_artrace),
        .s_axi_aridunq_i      (s_axi_aridunq),
        .s_axi_rvalid_o       (s_axi_rvalid),
        .s_axi_rready_i       (s_axi_rready),
        .s_axi_rid_o          (s_axi_rid),
        .s_axi_rdata_o        (s_axi_rdata),
        .s_axi_rresp_o        (s_axi_rresp),
        .s_axi_rlast_o        (s_axi_rlast),
        .s_axi_rtrace_o       (s_axi_rtrace),
        .s_axi_ridunq_o       (s_axi_ridunq),
        .m_axi_awvalid_o      (m_axi_awvalid),
        .m_axi_awready_i      (m_axi_awready),
        .m_axi_awid_o         (m_axi_awid),
        .m_axi_awaddr_o       (m_axi_awaddr),
        .m_axi_awlen_o        (m_axi_awlen),
        .m_axi_awsize_o       (m_axi_awsize),
        .m_axi_awburst_o      (m_axi_awburst),
        .m_axi_awlock_o       (m_axi_awlock),
        .m_axi_awcache_o      (m_axi_awcache),
        .m_axi_awprot_o       (m_axi_awprot),
        .m_axi_awqos_o        (m_axi_awqos),
        .m_axi_awregion_o     (m_axi_awregion),
        .m_axi_awtrace_o      (m_axi_awtrace),
        .m_axi_awidunq_o      (m_axi_awidunq),
        .m_axi_awakeup_o      (m_axi_awakeup),
        .m_axi_wvalid_o       (m_axi_wvalid),
        .m_axi_wready_i       (m_axi_wready),
        .m_axi_wdata_o        (m_axi_wdata),
        .m_axi_wstrb_o        (m_axi_wstrb),
        .m_axi_wlast_o        (m_axi_wlast),
        .m_axi_wtrace_o       (m_axi_wtrace),
        .m_axi_bvalid_i       (m_axi_bvalid),
        .m_axi_bready_o       (m_axi_bready),
        .m_axi_bid_i          (m_axi_bid),
        .m_axi_bresp_i        (m_axi_bresp),
        .m_axi_btrace_i       (m_axi_btrace),
        .m_axi_bidunq_i       (m_axi_bidunq),
        .m_axi_arvalid_o      (m_axi_arvalid),
        .m_axi_arready_i      (m_axi_arready),
        .m_axi_arid_o         (m_axi_arid),
        .m_axi_araddr_o       (m_axi_araddr),
        .m_axi_arlen_o        (m_axi_arlen),
        .m_axi_arsize_o       (m_axi_arsize),
        .m_axi_arburst_o      (m_axi_arburst),
        .m_axi_arlock_o       (m_axi_arlock),
        .m_axi_arcache_o      (m_axi_arcache),
        .m_axi_arprot_o       (m_axi_arprot),
        .m_axi_arqos_o        (m_axi_arqos),
        .m_axi_arregion_o     (m_axi_arregion),
        .m_axi_artrace_o      (m_axi_artrace),
        .m_axi_aridunq_o      (m_axi_aridunq),
        .m_axi_rvalid_i       (m_axi_rvalid),
        .m_axi_rready_o       (m_axi_rready),
        .m_axi_rid_i          (m_axi_rid),
        .m_axi_rdata_i        (m_axi_rdata),
        .m_axi_rresp_i        (m_axi_rresp),
        .m_axi_rlast_i        (m_axi_rlast),
        .m_axi_rtrace_i       (m_axi_rtrace),
        .m_axi_ridunq_i       (m_axi_ridunq),
        .node_tx_tvalid_o     (mesh_s_axis_tvalid[n]),
        .node_tx_tready_i     (mesh_s_axis_tready[n]),
        .node_tx_tdata_o      (mesh_s_axis_tdata[n]),
        .node_tx_tlast_o      (mesh_s_axis_tlast[n]),
        .node_tx_tdest_o      (mesh_s_axis_tdest[n]),
        .node_tx_tuser_o      (mesh_s_axis_tuser[n]),
        .node_tx_space_i      ({mesh_s_axis_space[n][CLASS_RSP], request_space}),
        .node_rx_tvalid_i     (ni_rx_tvalid),
        .node_rx_tready_o     (ni_rx_tready),
        .node_rx_tdata_i      (ni_rx_tdata),
        .node_rx_tlast_i      (ni_rx_tlast),
        .node_rx_tid_i        (ni_rx_tid),
        .node_rx_tuser_i      (ni_rx_tuser),
        .node_rx_class_ready_o(mesh_m_axis_class_ready[n]),
        .psel_i               (ni_psel),
        .penable_i            (ni_penable),
        .pwrite_i             (ni_pwrite),
        .paddr_i              (ni_paddr),
        .pwdata_i             (ni_pwdata),
        .pstrb_i              (ni_pstrb),
        .pprot_i              (ni_pprot),
        .prdata_o             (ni_prdata),
        .pready_o             (ni_pready),
        .pslverr_o            (ni_pslverr),
        .irq_o                (ni_irq)
    );

    // ------------------------------------------------------------------------
    // Injection rules
    // ------------------------------------------------------------------------
    // Packet length and destination come from the header beat, at the bit
    // positions of the datasheet, not from the design's own header types.
    localparam int unsigned HdrAddrLsb = 7;
    localparam int unsigned HdrReqLenLsb = 55;
    localparam int unsigned HdrRspLenLsb = 7;
    localparam int unsigned HdrLenW = 3;
    localparam int unsigned PacketW = 4;

    logic                        tx_valid;
    logic                        tx_ready;
    logic                        tx_fire;
    logic                        tx_start;
    logic      [FLIT_DATA_W-1:0] tx_data;
    logic      [            1:0] tx_kind;
    logic                        tx_class;
    logic      [    PacketW-1:0] tx_length;
    logic      [    PacketW-1:0] tx_packet_length;
    logic      [    PacketW-1:0] tx_packet_taken;
    sw_coord_t                   tx_dest;
    logic                        tx_dest_in_mesh;
    logic                        tx_open_q;
    logic      [    PacketW-1:0] tx_length_q;
    logic      [    PacketW-1:0] tx_taken_q;
    logic      [    COORD_W-1:0] tx_dest_q;
    logic      [            0:0] tx_user_q;

    assign tx_valid = mesh_s_axis_tvalid[n];
    assign tx_ready = mesh_s_axis_tready[n];
    assign tx_fire  = tx_valid && tx_ready;
    assign tx_start = tx_valid && !tx_open_q;
    assign tx_data  = mesh_s_axis_tdata[n];
    assign tx_kind  = tx_data[1:0];
    assign tx_class = tx_kind[1];

    always_comb begin
      case (tx_kind)
        2'd1:    tx_length = PacketW'(tx_data[HdrReqLenLsb+:HdrLenW]) + PacketW'(2);
        2'd2:    tx_length = PacketW'(tx_data[HdrRspLenLsb+:HdrLenW]) + PacketW'(2);
        default: tx_length = PacketW'(2);
      endcase
    end

    assign tx_packet_length = tx_open_q ? tx_length_q : tx_length;
    assign tx_packet_taken = tx_open_q ? tx_taken_q : '0;
    assign tx_dest = sw_coord_t'(mesh_s_axis_tdest[n]);
    assign tx_dest_in_mesh = (int'(tx_dest.x) < MX) && (int'(tx_dest.y) < MY) &&
        (int'(tx_dest.z) < MZ);

    always_ff @(posedge clk_i or negedge tile_rst_n) begin
      if (!tile_rst_n) begin
        tx_open_q   <= 1'b0;
        tx_length_q <= '0;
        tx_taken_q  <= '0;
        tx_dest_q   <= '0;
        tx_user_q   <= '0;
      end else begin
        if (tx_start) begin
          tx_open_q   <= 1'b1;
          tx_length_q <= tx_length;
          tx_dest_q   <= mesh_s_axis_tdest[n];
          tx_user_q   <= mesh_s_axis_tuser[n];
        end
        if (tx_fire) begin
          tx_taken_q <= tx_packet_taken + PacketW'(1);
          if (mesh_s_axis_tlast[n]) begin
            tx_open_q <= 1'b0;
          end
        end
      end
    end

    `SW_ASSERT(a_tx_request_room, tx_start && !tx_class |-> request_space >= tx_length, clk_i,
               tile_rst_n)
    `SW_ASSERT(a_tx_response_space, tx_start && tx_class |-> mesh_s_axis_space[n][CLASS_RSP] != '0,
               clk_i, tile_rst_n)
    `SW_ASSERT(a_tx_user_class, tx_start |-> mesh_s_axis_tuser[n] == tx_class, clk_i, tile_rst_n)
    `SW_ASSERT(
        a_tx_request_dest,
        tx_start && !tx_class |-> mesh_s_axis_tdest[n] == tx_data[HdrAddrLsb+NODE_LSB+:COORD_W],
        clk_i, tile_rst_n)
    `SW_ASSERT(a_tx_response_dest, tx_start && tx_class |-> tx_dest_in_mesh, clk_i, tile_rst_n)
    `SW_ASSERT(a_tx_no_gap, tx_open_q |-> tx_valid, clk_i, tile_rst_n)
    `SW_ASSERT(a_tx_steady_route,
               tx_open_q |-> mesh_s_axis_tdest[n] == tx_dest_q && mesh_s_axis_tuser[n] == tx_user_q,
               clk_i, tile_rst_n)
    `SW_ASSERT(
        a_tx_last_beat,
        tx_fire |-> mesh_s_axis_tlast[n] == (tx_packet_taken + PacketW'(1) == tx_packet_length),
        clk_i, tile_rst_n)
    `SW_ASSERT_HANDSHAKE(
        a_tx_hold, tx_valid, tx_ready, {
        mesh_s_axis_tdata[n], mesh_s_axis_tlast[n], mesh_s_axis_tdest[n], mesh_s_axis_tuser[n]},
        clk_i, tile_rst_n)
  end

  // --------------------------------------------------------------------------
  // Cycle count since reset release, for latency measurements
  // --------------------------------------------------------------------------
  logic [31:0] mon_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_cycle <= '0;
    end else begin
      mon_cycle <= mon_cycle + 32'd1;
    end
  end

endmodule
