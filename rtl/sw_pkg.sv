// ============================================================================
// sw_pkg.sv : Sternway-NoC shared types and constants
// ============================================================================

package sw_pkg;

  // --------------------------------------------------------------------------
  // Build options (defaults of the node and mesh parameters)
  // --------------------------------------------------------------------------
  localparam bit THERMAL_EN_DEFAULT = 1'b1;
  localparam bit NONMINIMAL_EN_DEFAULT = 1'b1;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned X_W = 3;
  localparam int unsigned Y_W = 3;
  localparam int unsigned Z_W = 2;
  localparam int unsigned COORD_W = X_W + Y_W + Z_W;
  localparam int unsigned LTH_W = 3;
  localparam int unsigned MAX_MX = 8;
  localparam int unsigned MAX_MY = 8;
  localparam int unsigned MAX_MZ = 4;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_PORTS = 7;
  localparam int unsigned NUM_DIRS = 6;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_EAST  = 3'd0,
    PORT_WEST  = 3'd1,
    PORT_NORTH = 3'd2,
    PORT_SOUTH = 3'd3,
    PORT_UP    = 3'd4,
    PORT_DOWN  = 3'd5,
    PORT_LOCAL = 3'd6
  } sw_port_e;

  // One bit per port, indexed by sw_port_e
  typedef logic [NUM_PORTS-1:0] sw_port_mask_t;

  // --------------------------------------------------------------------------
  // Virtual channels: VC number is {epoch, class}
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned NUM_EPOCHS = 2;
  localparam int unsigned MAX_VCS = NUM_CLASSES * NUM_EPOCHS;
  localparam int unsigned VC_W = 2;
  localparam int unsigned AGE_W = 4;

  // --------------------------------------------------------------------------
  // Class buffers and the sending rule
  // --------------------------------------------------------------------------
  // Ten slots per class are shared by its two epoch VCs. Each VC is
  // guaranteed VC_MIN_SLOTS and holds at most VC_DEPTH. Without the epoch
  // sets a class buffer has VC_DEPTH slots for its one VC.
  localparam int unsigned CLASS_SLOTS = 10;
  localparam int unsigned VC_DEPTH = 8;
  localparam int unsigned VC_MIN_SLOTS = 2;

  // Outstanding flits and free counts, 0 to VC_DEPTH
  localparam int unsigned CREDIT_W = 4;

  // Ingress space per class at the local port
  localparam int unsigned SPACE_W = 4;

  typedef enum logic [VC_W-1:0] {
    VC_E0_C0 = 2'd0,
    VC_E0_C1 = 2'd1,
    VC_E1_C0 = 2'd2,
    VC_E1_C1 = 2'd3
  } sw_vc_e;

  // --------------------------------------------------------------------------
  // Packets
  // --------------------------------------------------------------------------
  localparam int unsigned FLIT_DATA_W = 256;
  localparam int unsigned PKT_MIN_FLITS = 2;
  localparam int unsigned PKT_MAX_FLITS = 8;

  typedef enum logic {
    MODE_TRB = 1'b0,
    MODE_THB = 1'b1
  } sw_mode_e;

  // Field order of TDEST, TID and the header coordinates
  typedef struct packed {
    logic [Z_W-1:0] z;
    logic [Y_W-1:0] y;
    logic [X_W-1:0] x;
  } sw_coord_t;

  typedef struct packed {
    sw_coord_t        dst;
    sw_coord_t        src;
    logic             msg_class;
    sw_mode_e         mode;
    logic [LTH_W-1:0] lth;
    logic             epoch;
    sw_port_mask_t    route_mask;
  } sw_header_t;

  localparam int unsigned HEADER_W = $bits(sw_header_t);

  // --------------------------------------------------------------------------
  // Links
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic [VC_W-1:0]        vc;
    logic                   head;
    logic                   tail;
    sw_header_t             header;
    logic [FLIT_DATA_W-1:0] data;
  } sw_flit_t;

  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
  } sw_credit_t;

  localparam int unsigned FLIT_W = $bits(sw_flit_t);

  // --------------------------------------------------------------------------
  // Thermal regulation
  // --------------------------------------------------------------------------
  localparam int unsigned TEMP_W = 10;
  localparam int unsigned FLOOR_W = 8;

  typedef struct packed {
    sw_mode_e           mode;
    logic [LTH_W-1:0]   lth;
    logic               epoch;
    logic               drained;
    logic               throttle;
    logic [TEMP_W-1:0]  t_l;
    logic [FLOOR_W-1:0] floor;
  } sw_state_word_t;

  // Child to parent: per-set idle AND and temperature maximum
  typedef struct packed {
    logic [NUM_EPOCHS-1:0] idle;
    logic [TEMP_W-1:0]     temp_max;
  } sw_sb_partial_t;

  typedef struct packed {
    sw_sb_partial_t partial;
    sw_state_word_t state;
  } sw_sb_link_t;

  localparam int unsigned SAMPLE_PERIOD_W = 24;

  // Controller configuration, from the register block
  typedef struct packed {
    logic [TEMP_W-1:0]          t_l;
    logic [TEMP_W-1:0]          t_s;
    logic [SAMPLE_PERIOD_W-1:0] sample_period;
    logic [FLOOR_W-1:0]         floor;
    logic                       enable;
  } sw_ctrl_cfg_t;

  // Controller status, to the register block
  typedef struct packed {
    sw_state_word_t    state;
    logic              change_held;
    logic              drain_stall;
    logic [TEMP_W-1:0] last_max;
    logic [31:0]       state_changes;
    logic [31:0]       drain_cycles;
    logic [TEMP_W-1:0] temp_max;
  } sw_ctrl_status_t;

  // Configuration after reset
  localparam sw_ctrl_cfg_t CTRL_CFG_RESET = '{
      t_l: '1,
      t_s: '0,
      sample_period: SAMPLE_PERIOD_W'(1024),
      floor: FLOOR_W'(64),
      enable: 1'b1
  };

  // Routing part of the state word, as the controller holds it
  typedef struct packed {
    sw_mode_e         mode;
    logic [LTH_W-1:0] lth;
  } sw_route_state_t;

  // --------------------------------------------------------------------------
  // Network interface
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    INGRESS_IDLE = 2'd0,
    INGRESS_SEND = 2'd1,
    INGRESS_DROP = 2'd2
  } sw_ingress_state_e;

  // Flit attributes kept beside a class buffer slot for the front logic
  typedef struct packed {
    logic          head;
    logic          tail;
    sw_port_mask_t route_mask;
  } sw_slot_attr_t;

  // Input unit slot: the header and the payload. The route mask is kept
  // beside the slot and replaced by the crossbar, and class and epoch are
  // those of the VC.
  typedef struct packed {
    sw_coord_t              dst;
    sw_coord_t              src;
    sw_mode_e               mode;
    logic [LTH_W-1:0]       lth;
    logic [FLIT_DATA_W-1:0] data;
  } sw_input_entry_t;

  // Egress slot: the source for TID, read on heads only, and the payload
  typedef struct packed {
    sw_coord_t              src;
    logic [FLIT_DATA_W-1:0] data;
  } sw_egress_entry_t;

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int unsigned num_vcs(bit thermal_en);
    return thermal_en ? MAX_VCS : NUM_CLASSES;
  endfunction

  function automatic int unsigned class_slots(bit thermal_en);
    return thermal_en ? CLASS_SLOTS : VC_DEPTH;
  endfunction

  function automatic logic [VC_W-1:0] vc_of(logic epoch, logic msg_class);
    return {epoch, msg_class};
  endfunction

  function automatic sw_port_e opposite_port(sw_port_e port);
    unique case (port)
      PORT_EAST:  return PORT_WEST;
      PORT_WEST:  return PORT_EAST;
      PORT_NORTH: return PORT_SOUTH;
      PORT_SOUTH: return PORT_NORTH;
      PORT_UP:    return PORT_DOWN;
      PORT_DOWN:  return PORT_UP;
      default:    return PORT_LOCAL;
    endcase
  endfunction

  // Reset state word: Tr_B, no hot region, epoch 0, both sets drained
  function automatic sw_state_word_t reset_state_word(int unsigned mz);
    sw_state_word_t word;
    word          = '0;
    word.mode     = MODE_TRB;
    word.lth      = LTH_W'(mz);
    word.epoch    = 1'b0;
    word.drained  = 1'b1;
    word.throttle = 1'b0;
    word.t_l      = '1;
    word.floor    = FLOOR_W'(64);
    return word;
  endfunction

endpackage
