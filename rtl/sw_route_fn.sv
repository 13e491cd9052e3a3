// ============================================================================
// sw_route_fn.sv : adaptive routing function with layer-rotated odd-even
// ============================================================================

module sw_route_fn
  import sw_pkg::*;
#(
    parameter bit NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input  sw_coord_t     cur_i,
    // verilator lint_off UNUSEDSIGNAL
    // Class, epoch and the incoming mask play no part in routing
    input  sw_header_t    header_i,
    // verilator lint_on UNUSEDSIGNAL
    output sw_port_mask_t mask_o
);

  // --------------------------------------------------------------------------
  // Distances
  // --------------------------------------------------------------------------
  logic signed [X_W:0] dist_x;
  logic signed [Y_W:0] dist_y;
  logic signed [Z_W:0] dist_z;

  assign dist_x = $signed({1'b0, header_i.dst.x}) - $signed({1'b0, cur_i.x});
  assign dist_y = $signed({1'b0, header_i.dst.y}) - $signed({1'b0, cur_i.y});
  assign dist_z = $signed({1'b0, header_i.dst.z}) - $signed({1'b0, cur_i.z});

  logic x_pos, x_neg, x_plus_one, x_minus_one;
  logic y_pos, y_neg, y_plus_one, y_minus_one;
  logic z_pos, z_neg, z_plus_one;

  assign x_neg       = dist_x[X_W];
  assign x_pos       = !dist_x[X_W] && (dist_x != '0);
  assign x_plus_one  = (dist_x == (X_W + 1)'(1));
  assign x_minus_one = (dist_x == '1);

  assign y_neg       = dist_y[Y_W];
  assign y_pos       = !dist_y[Y_W] && (dist_y != '0);
  assign y_plus_one  = (dist_y == (Y_W + 1)'(1));
  assign y_minus_one = (dist_y == '1);

  assign z_neg       = dist_z[Z_W];
  assign z_pos       = !dist_z[Z_W] && (dist_z != '0);
  assign z_plus_one  = (dist_z == (Z_W + 1)'(1));

  logic lateral_left;

  assign lateral_left = x_pos || x_neg || y_pos || y_neg;

  // --------------------------------------------------------------------------
  // Rotated frame
  // --------------------------------------------------------------------------
  // Column terms (e0 = D'x - C'x) and row signs (e1 = D'y - C'y) of the
  // unrotated model, picked by the layer of the current node
  logic col_pos, col_neg, col_plus_one;
  logic col_cur_odd, col_dst_odd, col_at_src;
  logic row_pos, row_neg;

  always_comb begin
    unique case (cur_i.z[1:0])
      2'd0: begin
        // 270 degrees: x' = y, y' = -x
        col_pos      = y_pos;
        col_neg      = y_neg;
        col_plus_one = y_plus_one;
        col_cur_odd  = cur_i.y[0];
        col_dst_odd  = header_i.dst.y[0];
        col_at_src   = (cur_i.y == header_i.src.y);
        row_pos      = x_neg;
        row_neg      = x_pos;
      end
      2'd1: begin
        // 180 degrees: x' = -x, y' = -y
        col_pos      = x_neg;
        col_neg      = x_pos;
        col_plus_one = x_minus_one;
        col_cur_odd  = cur_i.x[0];
        col_dst_odd  = header_i.dst.x[0];
        col_at_src   = (cur_i.x == header_i.src.x);
        row_pos      = y_neg;
        row_neg      = y_pos;
      end
      2'd2: begin
        // 90 degrees: x' = -y, y' = x
        col_pos      = y_neg;
        col_neg      = y_pos;
        col_plus_one = y_minus_one;
        col_cur_odd  = cur_i.y[0];
        col_dst_odd  = header_i.dst.y[0];
        col_at_src   = (cur_i.y == header_i.src.y);
        row_pos      = x_pos;
        row_neg      = x_neg;
      end
      2'd3: begin
        // 0 degrees
        col_pos      = x_pos;
        col_neg      = x_neg;
        col_plus_one = x_plus_one;
        col_cur_odd  = cur_i.x[0];
        col_dst_odd  = header_i.dst.x[0];
        col_at_src   = (cur_i.x == header_i.src.x);
        row_pos      = y_pos;
        row_neg      = y_neg;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Minimal odd-even in the rotated frame
  // --------------------------------------------------------------------------
  logic col_zero, row_zero, row_turn_ok;
  logic east_rot, west_rot, north_rot, south_rot;

  assign col_zero = !col_pos && !col_neg;
  assign row_zero = !row_pos && !row_neg;

  assign row_turn_ok = col_zero
                     || (col_pos && (col_cur_odd || col_at_src))
                     || (col_neg && !col_cur_odd);

  assign east_rot = col_pos && (row_zero || col_dst_odd || !col_plus_one);
  assign west_rot = col_neg;
  assign north_rot = row_pos && row_turn_ok;
  assign south_rot = row_neg && row_turn_ok;

  // Back to mesh ports
  logic east_lat, west_lat, north_lat, south_lat;

  always_comb begin
    unique case (cur_i.z[1:0])
      2'd0: begin
        east_lat  = south_rot;
        west_lat  = north_rot;
        north_lat = east_rot;
        south_lat = west_rot;
      end
      2'd1: begin
        east_lat  = west_rot;
        west_lat  = east_rot;
        north_lat = south_rot;
        south_lat = north_rot;
      end
      2'd2: begin
        east_lat  = north_rot;
        west_lat  = south_rot;
        north_lat = west_rot;
        south_lat = east_rot;
      end
      2'd3: begin
        east_lat  = east_rot;
        west_lat  = west_rot;
        north_lat = north_rot;
        south_lat = south_rot;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Vertical rules
  // --------------------------------------------------------------------------
  logic hot_region;

  assign hot_region = NONMINIMAL_EN
                    && ({1'b0, header_i.src.z} >= header_i.lth)
                    && ({1'b0, header_i.dst.z} >= header_i.lth);

  logic up_ok, down_ok, local_ok, lateral_ok;

  always_comb begin
    up_ok      = 1'b0;
    down_ok    = 1'b0;
    local_ok   = 1'b0;
    lateral_ok = 1'b0;

    if (!lateral_left) begin
      up_ok    = z_pos;
      down_ok  = z_neg;
      local_ok = !z_pos && !z_neg;
    end else if (header_i.mode == MODE_TRB) begin
      up_ok      = z_pos && (header_i.dst.z[0] || !z_plus_one);
      down_ok    = z_neg;
      lateral_ok = 1'b1;
      if (z_pos && (cur_i.z != header_i.src.z) && !cur_i.z[0]) begin
        lateral_ok = 1'b0;
      end
      if (z_neg && cur_i.z[0]) begin
        lateral_ok = 1'b0;
      end
    end else begin
      // Hot-region traffic goes down even when that move is not minimal
      down_ok    = hot_region ? (cur_i.z != '0) : z_neg;
      lateral_ok = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Mask
  // --------------------------------------------------------------------------
  always_comb begin
    mask_o             = '0;
    mask_o[PORT_EAST]  = lateral_ok && east_lat;
    mask_o[PORT_WEST]  = lateral_ok && west_lat;
    mask_o[PORT_NORTH] = lateral_ok && north_lat;
    mask_o[PORT_SOUTH] = lateral_ok && south_lat;
    mask_o[PORT_UP]    = up_ok;
    mask_o[PORT_DOWN]  = down_ok;
    mask_o[PORT_LOCAL] = local_ok;
  end

endmodule
