// ============================================================================
// fv_credit_link.sv : credit conservation across one router link
// ============================================================================

module fv_credit_link
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input logic                        clk_i,
    // Upstream router: allocators and crossbar
    input logic          [NUM_VCS-1:0] up_va_grant_i,
    input logic                        up_sa_grant_i,
    input sw_port_mask_t               up_sa_in_onehot_i,
    input logic          [   VC_W-1:0] up_sa_vc_i,
    input logic                        up_sa_tail_i,
    input sw_flit_t                    up_xb_flit_i,
    // Downstream router: allocators
    input logic          [NUM_VCS-1:0] down_va_grant_i,
    input sw_port_e      [NUM_VCS-1:0] down_va_port_i,
    input logic                        down_sa_grant_i,
    input logic          [   VC_W-1:0] down_sa_grant_vc_i
);

  localparam int unsigned CLASS_VCS = NUM_VCS / NUM_CLASSES;
  localparam int unsigned NUM_SLOTS = (NUM_VCS == MAX_VCS) ? CLASS_SLOTS : VC_DEPTH;
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned SUM_W = CREDIT_W + 2;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Output unit, link and input unit
  // --------------------------------------------------------------------------
  sw_flit_t                                  link_flit;
  sw_credit_t                                link_credit;
  sw_port_mask_t                             up_xb_sel;
  logic          [NUM_VCS-1:0]               up_free;
  logic          [NUM_VCS-1:0]               up_credit_ok;
  logic          [NUM_VCS-1:0]               up_vc_idle;
  logic          [NUM_VCS-1:0][CREDIT_W-1:0] up_free_count;

  sw_output_unit #(
      .NUM_VCS(NUM_VCS)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .va_grant_i    (up_va_grant_i),
      .sa_grant_i    (up_sa_grant_i),
      .sa_in_onehot_i(up_sa_in_onehot_i),
      .sa_vc_i       (up_sa_vc_i),
      .sa_tail_i     (up_sa_tail_i),
      .credit_i      (link_credit),
      .xb_sel_o      (up_xb_sel),
      .xb_flit_i     (up_xb_flit_i),
      .flit_o        (link_flit),
      .free_o        (up_free),
      .credit_ok_o   (up_credit_ok),
      .vc_idle_o     (up_vc_idle),
      .free_count_o  (up_free_count)
  );

  logic          [NUM_VCS-1:0]            down_valid;
  logic          [NUM_VCS-1:0]            down_head;
  logic          [NUM_VCS-1:0]            down_tail;
  logic          [NUM_VCS-1:0]            down_owns;
  sw_port_e      [NUM_VCS-1:0]            down_out_port;
  logic          [NUM_VCS-1:0][AGE_W-1:0] down_age;
  logic          [NUM_VCS-1:0]            down_empty;
  logic          [NUM_VCS-1:0]            down_popped;
  logic          [NUM_VCS-1:0]            down_keep_valid;
  sw_port_mask_t [NUM_VCS-1:0]            down_keep_mask;
  logic          [NUM_VCS-1:0]            down_pop_valid;
  sw_port_mask_t [NUM_VCS-1:0]            down_pop_mask;
  sw_flit_t                               down_rd_flit;

  sw_input_unit #(
      .NUM_VCS(NUM_VCS)
  ) u_in (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flit_i           (link_flit),
      .credit_o         (link_credit),
      .vc_valid_o       (down_valid),
      .vc_head_o        (down_head),
      .vc_tail_o        (down_tail),
      .vc_owns_o        (down_owns),
      .vc_out_port_o    (down_out_port),
      .vc_age_o         (down_age),
      .vc_empty_o       (down_empty),
      .vc_popped_o      (down_popped),
      .cand_keep_valid_o(down_keep_valid),
      .cand_keep_mask_o (down_keep_mask),
      .cand_pop_valid_o (down_pop_valid),
      .cand_pop_mask_o  (down_pop_mask),
      .va_grant_i       (down_va_grant_i),
      .va_port_i        (down_va_port_i),
      .sa_grant_i       (down_sa_grant_i),
      .sa_grant_vc_i    (down_sa_grant_vc_i),
      .rd_flit_o        (down_rd_flit)
  );

  // --------------------------------------------------------------------------
  // Port-side counts
  // --------------------------------------------------------------------------
  // Per VC: flits written downstream and not popped, and packets open on the
  // upstream crossbar output.
  logic [NUM_VCS-1:0][COUNT_W-1:0] buffered_q;
  logic [NUM_VCS-1:0]              open_q;
  logic [NUM_VCS-1:0]              write;
  logic [NUM_VCS-1:0]              pop;
  logic [NUM_VCS-1:0]              crossing;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      write[v]    = link_flit.valid && (link_flit.vc == VC_W'(v));
      pop[v]      = down_sa_grant_i && (down_sa_grant_vc_i == VC_W'(v));
      crossing[v] = u_out.xb_valid_q && (u_out.xb_vc_q == VC_W'(v));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffered_q <= '0;
      open_q     <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        buffered_q[v] <= buffered_q[v] + COUNT_W'(write[v]) - COUNT_W'(pop[v]);
        if (crossing[v]) begin
          open_q[v] <= !up_xb_flit_i.tail;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Upstream: the switch allocator spends only a credit the counter shows,
  // and the crossbar delivers the granted VC's flit one cycle later, framed
  // as a packet. Downstream: grants as in the input unit proof.
  always_comb begin
    if (!rst_ni) begin
      assume (!up_sa_grant_i && (up_va_grant_i == '0));
      assume (!down_sa_grant_i && (down_va_grant_i == '0));
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (up_va_grant_i[v]) begin
          assume (up_free[v] && up_credit_ok[v]);
        end
      end
      if (up_sa_grant_i) begin
        assume (int'(up_sa_vc_i) < NUM_VCS);
        assume (up_credit_ok[up_sa_vc_i]);
        assume (!up_free[up_sa_vc_i] || up_va_grant_i[up_sa_vc_i]);
        assume ((up_sa_in_onehot_i != 0) && ((up_sa_in_onehot_i & (up_sa_in_onehot_i - 1)) == 0));
      end
      assume (up_xb_flit_i.valid == u_out.xb_valid_q);
      if (u_out.xb_valid_q) begin
        assume (up_xb_flit_i.vc == u_out.xb_vc_q);
        assume (up_xb_flit_i.head == !open_q[u_out.xb_vc_q]);
        assume (!(up_xb_flit_i.head && up_xb_flit_i.tail));
      end

      for (int v = 0; v < NUM_VCS; v++) begin
        if (down_va_grant_i[v]) begin
          assume (down_valid[v] && down_head[v] && !down_owns[v]);
        end
      end
      if (down_sa_grant_i) begin
        assume (int'(down_sa_grant_vc_i) < NUM_VCS);
        assume (down_valid[down_sa_grant_vc_i]);
        assume (down_owns[down_sa_grant_vc_i] || down_va_grant_i[down_sa_grant_vc_i]);
        assume (!(down_va_grant_i[down_sa_grant_vc_i] && down_tail[down_sa_grant_vc_i]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Flits crossing, on the link and buffered, plus the credit on its way
  // back, make up the outstanding count of every VC. The counts keep to the
  // sending rule, and the registered permission and free count follow it.
  logic [NUM_VCS-1:0][SUM_W-1:0] total;
  logic [NUM_VCS-1:0][SUM_W-1:0] claimed;
  logic [NUM_VCS-1:0][SUM_W-1:0] allowed;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      total[v] = SUM_W'(crossing[v]) + SUM_W'(write[v]) + SUM_W'(buffered_q[v])
               + SUM_W'(link_credit.valid && (link_credit.vc == VC_W'(v)));
      claimed[v] = SUM_W'(u_out.outstanding_q[v]);
      if (NUM_VCS == MAX_VCS) begin
        if (u_out.outstanding_q[v^NUM_CLASSES] > CREDIT_W'(VC_MIN_SLOTS)) begin
          claimed[v] += SUM_W'(u_out.outstanding_q[v^NUM_CLASSES]);
        end else begin
          claimed[v] += SUM_W'(VC_MIN_SLOTS);
        end
      end
      allowed[v] = (claimed[v] < SUM_W'(NUM_SLOTS)) ? SUM_W'(NUM_SLOTS) - claimed[v] : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        assert (int'(u_out.outstanding_q[v]) <= VC_DEPTH);
        assert (SUM_W'(u_out.outstanding_q[v]) == total[v]);
        assert (int'(claimed[v]) <= NUM_SLOTS);
        assert (up_credit_ok[v] == (allowed[v] != '0));
        assert (SUM_W'(up_free_count[v]) == allowed[v]);
        assert (up_vc_idle[v] == (u_out.outstanding_q[v] == '0));
        assert (!write[v] || (int'(buffered_q[v]) < VC_DEPTH));
        assert (down_valid[v] == (buffered_q[v] != '0));
      end
    end
  end

  // Occupancy of each class buffer within its slots
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic [SUM_W-1:0] held;

    always_comb begin
      held = '0;
      for (int e = 0; e < CLASS_VCS; e++) begin
        held += SUM_W'(buffered_q[e*NUM_CLASSES+c]);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (int'(held) <= NUM_SLOTS);
      end
    end

    for (genvar e = 0; e < CLASS_VCS; e++) begin : g_count
      always_comb begin
        if (rst_ni) begin
          assert (u_in.g_class[c].u_class_buf.g_vc[e].count_q == buffered_q[e*NUM_CLASSES+c]);
        end
      end
    end
  end

endmodule
