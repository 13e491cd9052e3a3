// ============================================================================
// sw_axi_port_select.sv : injection beat select for one slice
// ============================================================================

`include "sw_assert.svh"

(* keep_hierarchy *)
module sw_axi_port_select
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input  logic [  SPACE_W-1:0] request_space_i,
    input  logic [  SPACE_W-1:0] response_space_i,
    input  logic                 request_valid_i,
    input  logic [PKT_LEN_W-1:0] request_len_i,
    input  logic                 response_valid_i,
    input  logic                 cpl_first_i,
    input  logic                 locked_i,
    input  logic                 owner_cpl_i,
    input  logic [    WIDTH-1:0] request_i,
    input  logic [    WIDTH-1:0] response_i,
    output logic [    WIDTH-1:0] select_o
);

  logic request_fits;
  logic response_fits;
  logic use_cpl;

  assign request_fits  = request_valid_i && (request_space_i >= request_len_i);
  assign response_fits = response_valid_i && (response_space_i != '0);
  assign use_cpl       = locked_i ? owner_cpl_i : (cpl_first_i ? response_fits : !request_fits);
  assign select_o      = use_cpl ? response_i : request_i;

endmodule
