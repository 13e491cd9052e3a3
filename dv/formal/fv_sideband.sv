// ============================================================================
// fv_sideband.sv : drain barrier proof over a small sideband mesh
// ============================================================================

module fv_sideband
  import sw_pkg::*;
#(
    parameter int unsigned MX = 2,
    parameter int unsigned MY = 2,
    parameter int unsigned MZ = 1,
    localparam int unsigned NUM_NODES = MX * MY * MZ
) (
    input logic                                  clk_i,
    input sw_ctrl_cfg_t                          cfg_i,
    input logic         [NUM_NODES-1:0][TEMP_W-1:0] temp_i,
    // Stand-in network of each node
    input logic         [NUM_NODES-1:0]             start_i,
    input logic         [NUM_NODES-1:0]             close_i,
    input logic         [NUM_NODES-1:0]             inject_i,
    input logic         [NUM_NODES-1:0][NUM_EPOCHS-1:0] arrive_i,
    input logic         [NUM_NODES-1:0][NUM_EPOCHS-1:0] leave_i,
    input logic         [NUM_NODES-1:0][NUM_EPOCHS-1:0] busy_i
);

  localparam sw_state_word_t RESET_WORD = reset_state_word(MZ);

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Sideband links, indexed [sending node][port]
  // --------------------------------------------------------------------------
  sw_sb_link_t [NUM_DIRS-1:0] sb_link[NUM_NODES];
  sw_state_word_t             node_state[NUM_NODES];
  sw_state_word_t             root_word;
  logic [NUM_EPOCHS-1:0]      root_idle;
  logic [TEMP_W-1:0]          root_temp;

  // Items of each set held by each node, and the NI's adopted epoch and open
  // packet. A set bit covers any number of flits and credits of that set.
  logic [NUM_NODES-1:0][NUM_EPOCHS-1:0] held_q;
  logic [NUM_NODES-1:0]                 epoch_q;
  logic [NUM_NODES-1:0]                 open_q;
  logic [NUM_NODES-1:0]                 open_set_q;
  logic [NUM_NODES-1:0][NUM_EPOCHS-1:0] idle;
  logic [NUM_NODES-1:0][NUM_EPOCHS-1:0] idle_q;
  logic [NUM_EPOCHS-1:0]                anywhere;

  for (genvar k = 0; k < NUM_NODES; k++) begin : g_node
    localparam int unsigned X = k % MX;
    localparam int unsigned Y = (k / MX) % MY;
    localparam int unsigned Z = k / (MX * MY);
    localparam int NEIGHBOR[NUM_DIRS] = '{k + 1, k - 1, k + MX, k - MX, k + MX * MY, k - MX * MY};
    localparam bit HAS_NEIGHBOR[NUM_DIRS] = '{
        X + 1 < MX,
        X > 0,
        Y + 1 < MY,
        Y > 0,
        Z + 1 < MZ,
        Z > 0
    };

    sw_coord_t                  coord;
    sw_sb_link_t [NUM_DIRS-1:0] sb_in;
    logic [NUM_EPOCHS-1:0]      node_root_idle;
    logic [TEMP_W-1:0]          node_root_temp;

    assign coord.x = X_W'(X);
    assign coord.y = Y_W'(Y);
    assign coord.z = Z_W'(Z);

    for (genvar p = 0; p < NUM_DIRS; p++) begin : g_port
      localparam int unsigned BACK = int'(opposite_port(sw_port_e'(p)));
      if (HAS_NEIGHBOR[p]) begin : g_link
        assign sb_in[p] = sb_link[NEIGHBOR[p]][BACK];
      end else begin : g_edge
        assign sb_in[p] = '0;
      end
    end

    sw_sideband #(
        .MX(MX),
        .MY(MY),
        .MZ(MZ)
    ) u_sideband (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .node_coord_i(coord),
        .sb_i        (sb_in),
        .sb_o        (sb_link[k]),
        .idle_i      (idle_q[k]),
        .temp_i      (temp_i[k]),
        .ctrl_state_i((k == 0) ? root_word : RESET_WORD),
        .state_o     (node_state[k]),
        .root_idle_o (node_root_idle),
        .root_temp_o (node_root_temp)
    );

    if (k == 0) begin : g_root
      assign root_idle = node_root_idle;
      assign root_temp = node_root_temp;
    end

    // ------------------------------------------------------------------------
    // Stand-in router and NI
    // ------------------------------------------------------------------------
    // The NI adopts the epoch at a packet boundary and injects only into the
    // set of its open packet. An item of a set can arrive only while some node
    // holds one of that set, because a flit or credit on a link keeps the
    // sender's credit counter short. Any item can leave (eject) at any time.
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q[k]     <= '0;
        epoch_q[k]    <= RESET_WORD.epoch;
        open_q[k]     <= 1'b0;
        open_set_q[k] <= 1'b0;
        idle_q[k]     <= '0;
      end else begin
        if (!open_q[k]) begin
          epoch_q[k] <= node_state[k].epoch;
          if (start_i[k]) begin
            open_q[k]     <= 1'b1;
            open_set_q[k] <= epoch_q[k];
          end
        end else if (close_i[k]) begin
          open_q[k] <= 1'b0;
        end
        for (int s = 0; s < NUM_EPOCHS; s++) begin
          if ((open_q[k] && inject_i[k] && (open_set_q[k] == 1'(s)))
              || (arrive_i[k][s] && anywhere[s])) begin
            held_q[k][s] <= 1'b1;
          end else if (leave_i[k][s]) begin
            held_q[k][s] <= 1'b0;
          end
        end
        idle_q[k] <= idle[k];
      end
    end

    always_comb begin
      for (int s = 0; s < NUM_EPOCHS; s++) begin
        idle[k][s] = !held_q[k][s] && (epoch_q[k] != 1'(s))
                   && !(open_q[k] && (open_set_q[k] == 1'(s))) && !busy_i[k][s];
      end
    end
  end

  always_comb begin
    anywhere = '0;
    for (int k = 0; k < NUM_NODES; k++) begin
      anywhere |= held_q[k];
    end
  end

  // --------------------------------------------------------------------------
  // Controller of the root
  // --------------------------------------------------------------------------
  sw_ctrl_status_t status;
  logic            drain_stall;

  sw_ctrl #(
      .MX(MX),
      .MY(MY),
      .MZ(MZ)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .is_root_i    (1'b1),
      .cfg_i        (cfg_i),
      .root_idle_i  (root_idle),
      .root_temp_i  (root_temp),
      .state_o      (root_word),
      .status_o     (status),
      .drain_stall_o(drain_stall)
  );

  always_comb begin
    assume (cfg_i.t_s < cfg_i.t_l);
    assume (cfg_i.sample_period != '0);
    assume (cfg_i.floor != '0);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // While the root shows the old set drained, no node holds or can create an
  // item of it.
  logic old_set;

  assign old_set = !root_word.epoch;

  always_comb begin
    if (rst_ni && root_word.drained) begin
      for (int k = 0; k < NUM_NODES; k++) begin
        assert (!held_q[k][old_set]);
        assert (!(open_q[k] && (open_set_q[k] == old_set)));
        assert (epoch_q[k] != old_set);
      end
    end
  end

endmodule
