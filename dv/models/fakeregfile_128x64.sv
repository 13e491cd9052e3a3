// ============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 1R1W register file
// ============================================================================

// Pins follow the macro's Liberty view. A read and a write of the same word
// on one edge (rclk and wclk tied together) return the old word, because
// both act on the edge with nonblocking assignments. The write mask selects
// bits. Words never written read as X.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    output logic [63:0] rdata_out,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[128];

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port, registered output held between reads
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // Unknown controls and addresses
`ifndef SYNTHESIS
  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("%m: write enable unknown");

  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("%m: write address unknown");

  a_ren_known :
  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("%m: read enable unknown");

  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("%m: read address unknown");
`endif

endmodule
