// ============================================================================
// sw_router.sv : seven-port wormhole router
// ============================================================================

`include "sw_assert.svh"

module sw_router
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS       = MAX_VCS,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  sw_coord_t                   node_coord_i,
    input  sw_flit_t   [ NUM_PORTS-1:0] flit_i,
    output sw_credit_t [ NUM_PORTS-1:0] credit_o,
    output sw_flit_t   [ NUM_PORTS-1:0] flit_o,
    input  sw_credit_t [ NUM_PORTS-1:0] credit_i,
    output logic       [NUM_EPOCHS-1:0] idle_o
);

  // --------------------------------------------------------------------------
  // Input VC state
  // --------------------------------------------------------------------------
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_valid;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_head;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_tail;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_owns;
  sw_port_e      [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_out_port;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0][   AGE_W-1:0] vc_age;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_empty;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               vc_popped;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_keep_valid;
  sw_port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_keep_mask;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_pop_valid;
  sw_port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0]               cand_pop_mask;
  sw_flit_t      [NUM_PORTS-1:0]                            rd_flit;

  // --------------------------------------------------------------------------
  // Selection and allocation
  // --------------------------------------------------------------------------
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               sel_valid;
  sw_port_e      [NUM_PORTS-1:0][NUM_VCS-1:0]               sel_port;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               owned_credit_ok;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               va_req;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               va_grant;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               sa_req;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               sa_spec;
  sw_port_e      [NUM_PORTS-1:0][NUM_VCS-1:0]               sa_port;
  logic          [NUM_PORTS-1:0]                            in_grant;
  logic          [NUM_PORTS-1:0][   VC_W-1:0]               in_grant_vc;
  logic          [NUM_PORTS-1:0]                            out_grant;
  sw_port_e      [NUM_PORTS-1:0]                            out_grant_in;
  logic          [NUM_PORTS-1:0][   VC_W-1:0]               out_grant_vc;
  sw_port_mask_t [NUM_PORTS-1:0]                            out_grant_onehot;
  logic          [NUM_PORTS-1:0]                            out_grant_tail;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               out_va_grant;

  // --------------------------------------------------------------------------
  // Output VC state and crossbar
  // --------------------------------------------------------------------------
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               out_free;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               out_credit_ok;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0]               out_vc_idle;
  logic          [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] out_credits;
  sw_port_mask_t [NUM_PORTS-1:0]                            xb_sel;
  sw_header_t    [NUM_PORTS-1:0]                            xb_header;
  sw_port_mask_t [NUM_PORTS-1:0]                            next_mask;
  sw_flit_t      [NUM_PORTS-1:0]                            xb_flit;

  // --------------------------------------------------------------------------
  // Input units
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    logic     [NUM_VCS-1:0] port_va_grant;
    sw_port_e [NUM_VCS-1:0] port_va_port;

    assign port_va_grant = va_grant[p];
    assign port_va_port  = sel_port[p];

    sw_input_unit #(
        .NUM_VCS(NUM_VCS)
    ) u_input_unit (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flit_i           (flit_i[p]),
        .credit_o         (credit_o[p]),
        .vc_valid_o       (vc_valid[p]),
        .vc_head_o        (vc_head[p]),
        .vc_tail_o        (vc_tail[p]),
        .vc_owns_o        (vc_owns[p]),
        .vc_out_port_o    (vc_out_port[p]),
        .vc_age_o         (vc_age[p]),
        .vc_empty_o       (vc_empty[p]),
        .vc_popped_o      (vc_popped[p]),
        .cand_keep_valid_o(cand_keep_valid[p]),
        .cand_keep_mask_o (cand_keep_mask[p]),
        .cand_pop_valid_o (cand_pop_valid[p]),
        .cand_pop_mask_o  (cand_pop_mask[p]),
        .va_grant_i       (port_va_grant),
        .va_port_i        (port_va_port),
        .sa_grant_i       (in_grant[p]),
        .sa_grant_vc_i    (in_grant_vc[p]),
        .rd_flit_o        (rd_flit[p])
    );
  end

  // --------------------------------------------------------------------------
  // Selection view of output VCs
  // --------------------------------------------------------------------------
  // An output VC whose owner has its tail at the front may be released by
  // this cycle's allocation. Selection counts it as free, so the next head
  // can win it in the following cycle without an idle cycle on the link. VC
  // allocation still checks the real ownership.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] out_releasing;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sel_free;

  always_comb begin
    out_releasing = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (vc_owns[p][v] && vc_valid[p][v] && vc_tail[p][v]
              && (vc_out_port[p][v] == sw_port_e'(o))) begin
            out_releasing[o][v] = 1'b1;
          end
        end
      end
    end
  end

  assign sel_free = out_free | out_releasing;

  // --------------------------------------------------------------------------
  // Route unit
  // --------------------------------------------------------------------------
  sw_route_unit #(
      .NUM_VCS      (NUM_VCS),
      .NONMINIMAL_EN(NONMINIMAL_EN)
  ) u_route_unit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .node_coord_i     (node_coord_i),
      .cand_keep_valid_i(cand_keep_valid),
      .cand_keep_mask_i (cand_keep_mask),
      .cand_pop_valid_i (cand_pop_valid),
      .cand_pop_mask_i  (cand_pop_mask),
      .vc_popped_i      (vc_popped),
      .out_credits_i    (out_credits),
      .out_free_i       (sel_free),
      .sel_valid_o      (sel_valid),
      .sel_port_o       (sel_port),
      .xb_header_i      (xb_header),
      .next_mask_o      (next_mask)
  );

  // --------------------------------------------------------------------------
  // Allocation requests
  // --------------------------------------------------------------------------
  // A head without an output VC asks for the selected one and, in the same
  // cycle, speculatively for the switch. An owner asks for the switch only
  // while its output VC has a credit.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        owned_credit_ok[p][v] = 1'b0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (vc_out_port[p][v] == sw_port_e'(o)) begin
            owned_credit_ok[p][v] = out_credit_ok[o][v];
          end
        end

        va_req[p][v]  = vc_valid[p][v] && vc_head[p][v] && !vc_owns[p][v] && sel_valid[p][v];
        sa_spec[p][v] = !vc_owns[p][v];
        sa_port[p][v] = vc_owns[p][v] ? vc_out_port[p][v] : sel_port[p][v];
        if (vc_owns[p][v]) begin
          sa_req[p][v] = vc_valid[p][v] && owned_credit_ok[p][v];
        end else begin
          sa_req[p][v] = va_req[p][v];
        end
      end
    end
  end

  sw_vc_alloc #(
      .NUM_VCS(NUM_VCS)
  ) u_vc_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (va_req),
      .req_port_i     (sel_port),
      .age_i          (vc_age),
      .out_free_i     (out_free),
      .out_credit_ok_i(out_credit_ok),
      .grant_o        (va_grant)
  );

  sw_sw_alloc #(
      .NUM_VCS(NUM_VCS)
  ) u_sw_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (sa_req),
      .req_spec_i    (sa_spec),
      .req_port_i    (sa_port),
      .age_i         (vc_age),
      .va_grant_i    (va_grant),
      .in_grant_o    (in_grant),
      .in_grant_vc_o (in_grant_vc),
      .out_grant_o   (out_grant),
      .out_grant_in_o(out_grant_in),
      .out_grant_vc_o(out_grant_vc)
  );

  // --------------------------------------------------------------------------
  // Grant fan-out to the output units
  // --------------------------------------------------------------------------
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        out_va_grant[o][v] = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          out_va_grant[o][v] |= va_grant[p][v] && sel_port[p][v] == sw_port_e'(o);
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      out_grant_tail[o] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_grant_onehot[o][p] = out_grant[o] && out_grant_in[o] == sw_port_e'(p);
        for (int v = 0; v < NUM_VCS; v++) begin
          if (out_grant_in[o] == sw_port_e'(p) && out_grant_vc[o] == VC_W'(v)) begin
            out_grant_tail[o] = vc_tail[p][v];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output units
  // --------------------------------------------------------------------------
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    sw_output_unit #(
        .NUM_VCS(NUM_VCS)
    ) u_output_unit (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .va_grant_i    (out_va_grant[o]),
        .sa_grant_i    (out_grant[o]),
        .sa_in_onehot_i(out_grant_onehot[o]),
        .sa_vc_i       (out_grant_vc[o]),
        .sa_tail_i     (out_grant_tail[o]),
        .credit_i      (credit_i[o]),
        .xb_sel_o      (xb_sel[o]),
        .xb_flit_i     (xb_flit[o]),
        .flit_o        (flit_o[o]),
        .free_o        (out_free[o]),
        .credit_ok_o   (out_credit_ok[o]),
        .vc_idle_o     (out_vc_idle[o]),
        .free_count_o  (out_credits[o])
    );
  end

  // --------------------------------------------------------------------------
  // Crossbar
  // --------------------------------------------------------------------------
  sw_xbar u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_flit_i  (rd_flit),
      .xb_sel_i   (xb_sel),
      .xb_header_o(xb_header),
      .next_mask_i(next_mask),
      .xb_flit_o  (xb_flit)
  );

  // --------------------------------------------------------------------------
  // Idle flags
  // --------------------------------------------------------------------------
  always_comb begin
    idle_o = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!vc_empty[p][v] || !out_vc_idle[p][v]) begin
          idle_o[v/NUM_CLASSES] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // State of the input VC that each output takes its flit from
  logic     [NUM_PORTS-1:0] granted_valid;
  logic     [NUM_PORTS-1:0] granted_owns;
  sw_port_e [NUM_PORTS-1:0] granted_out_port;
  logic     [NUM_PORTS-1:0] granted_va;
  sw_port_e [NUM_PORTS-1:0] granted_sel_port;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      granted_valid[o]    = 1'b0;
      granted_owns[o]     = 1'b0;
      granted_out_port[o] = PORT_EAST;
      granted_va[o]       = 1'b0;
      granted_sel_port[o] = PORT_EAST;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (out_grant_in[o] == sw_port_e'(p) && out_grant_vc[o] == VC_W'(v)) begin
            granted_valid[o]    = vc_valid[p][v];
            granted_owns[o]     = vc_owns[p][v];
            granted_out_port[o] = vc_out_port[p][v];
            granted_va[o]       = va_grant[p][v];
            granted_sel_port[o] = sel_port[p][v];
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output_check
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic [NUM_PORTS-1:0] owner;
      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_owner
        assign owner[p] = vc_owns[p][v] && vc_out_port[p][v] == sw_port_e'(o);
      end
      `SW_ASSERT(a_one_owner, $onehot0(owner))
      `SW_ASSERT(a_owner_matches, (|owner) == !out_free[o][v])
      `SW_ASSERT(
          a_released_with_tail,
          out_grant[o] && out_grant_vc[o] == VC_W'(v) && out_grant_tail[o] |=> out_free[o][v])
    end

    `SW_ASSERT(a_output_granted,
               out_grant[o] |->
               (granted_owns[o] && granted_out_port[o] == sw_port_e'(o)) ||
               (granted_va[o] && granted_sel_port[o] == sw_port_e'(o)))
    `SW_ASSERT(a_output_grant_matches_input,
               out_grant[o] |->
               in_grant[out_grant_in[o]] && in_grant_vc[out_grant_in[o]] == out_grant_vc[o])
    `SW_ASSERT(a_output_vc_flit, out_grant[o] |-> granted_valid[o])
    `SW_ASSERT(a_output_vc_range, out_grant[o] |-> int'(out_grant_vc[o]) < NUM_VCS)
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input_check
    logic [NUM_PORTS-1:0] users;
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_user
      assign users[o] = out_grant[o] && out_grant_in[o] == sw_port_e'(p);
    end
    `SW_ASSERT(a_input_grant_matches_output, in_grant[p] == (|users))
    `SW_ASSERT(a_input_one_output, $onehot0(users))

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      `SW_ASSERT(a_grant_only_free_head, va_grant[p][v] |-> va_req[p][v])
      `SW_ASSERT(a_body_owns, vc_valid[p][v] && !vc_head[p][v] |-> vc_owns[p][v])
      `SW_ASSERT(a_tail_releases_input,
                 in_grant[p] && in_grant_vc[p] == VC_W'(v) && vc_tail[p][v] |=> !vc_owns[p][v])
    end
  end
`endif

endmodule
