package sk_pkg;

  // widths fixed at their largest legal values
  localparam int KEY_W = 384;
  localparam int RES_W = 64;
  localparam int ADDR_W = 128;
  localparam int PORT_W = 16;
  localparam int PROFILE_W = 6;
  localparam int TREE_W = 2;
  localparam int MAX_TREES = 4;
  localparam int RULE_ID_W = 15;
  localparam int PRIO_W = 16;
  localparam int ACTION_INDEX_W = 16;
  localparam int ROW_W = 16;
  localparam int REGION_W = 7;
  localparam int EPOCH_W = 8;
  localparam int SPILL_INDEX_W = 6;
  localparam int MEM_ID_W = 7;
  localparam int INJ_POS_W = 10;
  localparam int ROUTE_TABLE_W = 4;
  localparam int MAX_ROUTE_TABLES = 16;
  localparam int NEXT_HOP_W = 16;
  localparam int TUSER_W = 64;
  localparam int MAX_LANES = 2;
  localparam int LANE_W = 1;
  // keys of one beat, 0 to MAX_LANES
  localparam int KEY_COUNT_W = LANE_W + 1;

  // pipeline timing, in cycles after the key handshake
  localparam int LATENCY = 40;
  localparam int ROOT_DELAY = 2;
  localparam int STAGE_NORM = 1;
  localparam int STAGE_ROOT = 2;
  localparam int STAGE_CUT0 = 3;
  localparam int STAGE_CUT1 = 6;
  localparam int STAGE_SPLIT0 = 9;
  localparam int STAGES_PER_LEVEL = 3;
  localparam int SPLIT_LEVELS = 6;
  localparam int STAGE_LEAF = 27;
  localparam int LEAF_STAGES = 5;
  localparam int STAGE_SPILL = 3;
  localparam int SPILL_STAGES_PER_LEVEL = 2;
  localparam int STAGE_MERGE = 32;
  localparam int STAGE_ACTION = 34;
  localparam int STAGE_SELECT = 36;
  localparam int STAGE_METER_BOUNDS = 37;
  localparam int STAGE_METER_LOOP = 38;
  localparam int STAGE_RESULT = 39;
  localparam int STAGE_LAST_READ = STAGE_ACTION;
  localparam int RESULT_FIFO_DEPTH = LATENCY + 2;
  localparam int CREDIT_LIMIT = LATENCY - 2;
  localparam int ADMIT_SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int IDLE_SLOT = 7;

  // key
  typedef struct packed {
    logic [14:0]          reserved;
    logic                 ipv4;
    logic [15:0]          tag;
    logic [PROFILE_W-1:0] profile;
    logic [15:0]          frame_length;
    logic [7:0]           ingress_port;
    logic [7:0]           tcp_flags;
    logic [5:0]           dscp;
    logic [11:0]          vlan;
    logic [7:0]           protocol;
    logic [PORT_W-1:0]    dst_port;
    logic [PORT_W-1:0]    src_port;
    logic [ADDR_W-1:0]    dst_addr;
    logic [ADDR_W-1:0]    src_addr;
  } key_t;

  // action
  typedef enum logic [1:0] {
    VERDICT_DROP     = 2'd0,
    VERDICT_PERMIT   = 2'd1,
    VERDICT_QUEUE    = 2'd2,
    VERDICT_SOFTWARE = 2'd3
  } verdict_e;

  typedef struct packed {
    logic [15:0] flow_mark;
    logic [3:0]  rate_class;
    logic        mirror;
    logic [5:0]  queue;
    verdict_e    verdict;
  } action_t;

  localparam int ACTION_DATA_W = $bits(action_t);
  localparam action_t ACTION_RESET = '{verdict: VERDICT_SOFTWARE, default: '0};

  // result
  typedef struct packed {
    action_t              action;
    logic                 err_bad_key;
    logic                 err_uncorrectable;
    logic                 spill_hit;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [15:0]          tag;
  } result_t;

  // result sideband, the low half of TUSER
  typedef struct packed {
    logic                  route_hit;
    logic [RULE_ID_W-1:0]  route_id;
    logic [NEXT_HOP_W-1:0] next_hop;
  } route_result_t;

  localparam int ROUTE_RES_W = $bits(route_result_t);

  // meters: finish values and clocks in bytes modulo 2**METER_W, rates in
  // bytes per cycle with METER_FRAC_W fraction bits
  localparam int RATE_CLASS_W = 4;
  localparam int METER_PROFILES = 1 << RATE_CLASS_W;
  localparam int METER_W = 32;
  localparam int METER_FRAC_W = 24;
  localparam int METER_RATE_W = 31;
  localparam int METER_BURST_W = 25;
  localparam int METER_ACC_W = METER_W + METER_FRAC_W;
  localparam int FRAME_W = 16;
  localparam int METER_REBASE_LAG = 1 << (METER_W - 2);
  localparam int METER_WINDOW = STAGE_RESULT + 1 - (STAGE_ACTION + 1);
  localparam logic [MEM_ID_W-1:0] MEM_ID_METER = 7'h48;
  localparam int METER_REPAIRS = 2;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  // TUSER bits 34:32
  typedef struct packed {
    color_e color;
    logic   metered;
  } meter_result_t;

  localparam int METER_RES_W = $bits(meter_result_t);

  // one meter, as the host reads and writes it; class 0 with zero finish
  // values is a full row for every class
  typedef struct packed {
    logic [METER_W-1:0]      commit_finish;
    logic [METER_W-1:0]      peak_finish;
    logic [RATE_CLASS_W-1:0] rate_class;
  } meter_row_t;

  localparam int METER_ROW_W = $bits(meter_row_t);

  typedef struct packed {
    logic                     red_drop;
    logic [METER_BURST_W-1:0] commit_burst;
    logic [METER_BURST_W-1:0] peak_burst;
    logic [METER_RATE_W-1:0]  commit_rate;
    logic [METER_RATE_W-1:0]  peak_rate;
  } meter_profile_t;

  // lane to meter: the winner at the action read
  typedef struct packed {
    logic                 valid;
    logic [RULE_ID_W-1:0] rule_id;
    logic [FRAME_W-1:0]   frame_length;
  } meter_req_t;

  // lane to meter, two cycles later: the corrected class
  typedef struct packed {
    logic                    metered;
    logic [RATE_CLASS_W-1:0] rate_class;
  } meter_class_t;

  // meter to lane at the result stage
  typedef struct packed {
    color_e color;
    logic   drop;
    logic   uncorrectable;
  } meter_rsp_t;

  typedef enum logic [1:0] {
    METER_OP_READ  = 2'd0,
    METER_OP_WRITE = 2'd1,
    METER_OP_RESET = 2'd2
  } meter_op_e;

  typedef struct packed {
    logic                 valid;
    meter_op_e            op;
    logic [RULE_ID_W-1:0] rule_id;
    meter_row_t           row;
  } meter_cmd_t;

  typedef struct packed {
    logic       done;
    logic       uncorrectable;
    meter_row_t row;
  } meter_cmd_rsp_t;

  // bank b = 2 * writer + reader, memory ID MEM_ID_METER + b, one bank at LANES = 1
  localparam int METER_BANK_W = 2;

  function automatic int meter_banks(int lanes);
    return lanes * lanes;
  endfunction

  // one bank's error on a read whose row was used
  typedef struct packed {
    logic                    valid;
    logic                    uncorrectable;
    logic                    sweep;
    logic [METER_BANK_W-1:0] bank;
    logic [RULE_ID_W-1:0]    row;
  } meter_report_t;

  // per-profile choice of route table by key family
  typedef struct packed {
    logic                     ipv6_enable;
    logic [ROUTE_TABLE_W-1:0] ipv6_table;
    logic                     ipv4_enable;
    logic [ROUTE_TABLE_W-1:0] ipv4_table;
  } route_select_t;

  // rule match fields, shared by leaf slots and spill entries
  typedef struct packed {
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
    logic [7:0]           ingress_mask;
    logic [7:0]           ingress_value;
    logic [7:0]           flags_mask;
    logic [7:0]           flags_value;
    logic [5:0]           dscp_mask;
    logic [5:0]           dscp_value;
    logic [11:0]          vlan_mask;
    logic [11:0]          vlan_value;
    logic [7:0]           proto_mask;
    logic [7:0]           proto_value;
    logic [15:0]          length_hi;
    logic [15:0]          length_lo;
    logic [PORT_W-1:0]    dst_port_hi;
    logic [PORT_W-1:0]    dst_port_lo;
    logic [PORT_W-1:0]    src_port_hi;
    logic [PORT_W-1:0]    src_port_lo;
    logic [7:0]           dst_len;
    logic [ADDR_W-1:0]    dst_value;
    logic [7:0]           src_len;
    logic [ADDR_W-1:0]    src_value;
  } rule_t;

  localparam int RULE_W = $bits(rule_t);

  typedef struct packed {
    logic                      valid;
    logic [ACTION_INDEX_W-1:0] action_index;
    rule_t                     rule;
  } leaf_slot_t;

  typedef struct packed {
    action_t action;
    rule_t   rule;
  } spill_entry_t;

  localparam int SPILL_ENTRY_W = $bits(spill_entry_t);
  localparam int SPILL_STAGE_WORDS = SPILL_ENTRY_W / 32;

  // tree levels named by a pointer
  typedef enum logic [3:0] {
    LEVEL_NONE   = 4'd0,
    LEVEL_CUT0   = 4'd1,
    LEVEL_CUT1   = 4'd2,
    LEVEL_SPLIT0 = 4'd3,
    LEVEL_SPLIT1 = 4'd4,
    LEVEL_SPLIT2 = 4'd5,
    LEVEL_SPLIT3 = 4'd6,
    LEVEL_SPLIT4 = 4'd7,
    LEVEL_SPLIT5 = 4'd8,
    LEVEL_LEAF   = 4'd9
  } level_e;

  typedef struct packed {
    logic [3:0]       count;
    logic [ROW_W-1:0] address;
    level_e           level;
  } pointer_t;

  typedef struct packed {
    logic [3:0] dst_bits;
    logic [6:0] dst_shift;
    logic [3:0] src_bits;
    logic [6:0] src_shift;
  } cut_param_t;

  localparam int CUT_INDEX_W = 8;

  typedef struct packed {
    cut_param_t param;
    pointer_t   pointer;
  } cut_word_t;

  typedef enum logic [2:0] {
    FIELD_SRC_ADDR = 3'd0,
    FIELD_DST_ADDR = 3'd1,
    FIELD_SRC_PORT = 3'd2,
    FIELD_DST_PORT = 3'd3,
    FIELD_PROTOCOL = 3'd4
  } split_field_e;

  typedef struct packed {
    pointer_t [3:0]         child;
    logic [2:0][ADDR_W-1:0] threshold;
    split_field_e           field;
  } split_node_t;

  typedef struct packed {
    pointer_t              pointer;
    cut_param_t            param;
    logic [REGION_W-1:0]   region;
    logic                  valid;
  } descriptor_t;

  localparam int CUT_DATA_W = $bits(cut_word_t);
  localparam int SPLIT_DATA_W = $bits(split_node_t);
  localparam int LEAF_DATA_W = $bits(leaf_slot_t);
  localparam int DESC_W = $bits(descriptor_t);
  localparam int ACTION_WORDS = 4;
  localparam int ACTION_ROW_DATA_W = ACTION_WORDS * ACTION_DATA_W;

  // extended hamming: r check bits with 2**r >= k + r + 1, plus overall parity
  function automatic int secded_check_bits(int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  function automatic int secded_cw_width(int data_w);
    return data_w + secded_check_bits(data_w);
  endfunction

  localparam int CUT_CW_W = secded_cw_width(CUT_DATA_W);
  localparam int SPLIT_CW_W = secded_cw_width(SPLIT_DATA_W);
  localparam int LEAF_CW_W = secded_cw_width(LEAF_DATA_W);
  localparam int ACTION_CW_W = secded_cw_width(ACTION_DATA_W);

  // memory targets of the image port and the region table
  typedef enum logic [3:0] {
    MEM_CUT0   = 4'd0,
    MEM_CUT1   = 4'd1,
    MEM_SPLIT0 = 4'd2,
    MEM_SPLIT1 = 4'd3,
    MEM_SPLIT2 = 4'd4,
    MEM_SPLIT3 = 4'd5,
    MEM_SPLIT4 = 4'd6,
    MEM_SPLIT5 = 4'd7,
    MEM_LEAF   = 4'd8,
    MEM_ACTION = 4'd9
  } mem_e;

  // memories whose rows take four image beats
  function automatic logic four_beat(mem_e mem);
    return mem inside {[MEM_SPLIT0 : MEM_LEAF]};
  endfunction

  localparam int REGION_RANGES = 10;

  // memories of one tree pipeline, as numbered on its maintenance ports
  localparam int TREE_MEMS = 16;
  localparam int LOCAL_CUT0 = 0;
  localparam int LOCAL_CUT1 = 1;
  localparam int LOCAL_SPLIT0 = 2;
  localparam int LOCAL_LEAF0 = 8;
  localparam logic [MEM_ID_W-1:0] MEM_ID_ACTION = 7'h40;

  // image port address
  localparam int IMG_ADDR_W = 40;
  localparam int IMG_DATA_W = 128;
  localparam int IMG_ID_W = 4;
  localparam int IMG_TARGET_LSB = 36;
  localparam int IMG_PIPE_LSB = 34;
  localparam int IMG_REGION_LSB = 27;
  localparam int IMG_OFFSET_W = 27;
  localparam int IMG_BEAT_BYTES = 16;
  localparam int MAX_ROW_BEATS = 4;
  localparam int MAX_ROW_DATA_W = MAX_ROW_BEATS * IMG_DATA_W;

  // memory depths per tree pipeline; TREES rounds up to a power of two
  function automatic int tree_share(int rules, int trees);
    int pow;
    pow = 1;
    while (pow < trees) pow = pow * 2;
    return rules / pow;
  endfunction

  function automatic int cut0_depth(int rules, int trees);
    return tree_share(rules, trees);
  endfunction

  function automatic int cut1_depth(int rules, int trees);
    return 2 * tree_share(rules, trees);
  endfunction

  function automatic int split_depth(int rules, int trees);
    return tree_share(rules, trees) / 8;
  endfunction

  function automatic int leaf_depth(int rules, int trees, int leaf_size);
    return 2 * tree_share(rules, trees) / leaf_size;
  endfunction

  function automatic int action_depth(int rules);
    return 2 * rules / ACTION_WORDS;
  endfunction

  // ram tiling: up to RAM_FLOP_MAX_BITS in flops, else the macro shape of the
  // port kind with the fewest tiles, then the fewest macro bits, then the
  // earliest in the table
  typedef enum logic {
    RAM_1RW  = 1'b0,
    RAM_1R1W = 1'b1
  } ram_port_e;

  typedef struct packed {
    ram_port_e port;
    int        depth;
    int        width;
  } ram_shape_t;

  localparam int RAM_FLOP_MAX_BITS = 4096;

  // fakeram7 and fakeregfile macros
  localparam int RAM_SHAPES = 9;
  localparam ram_shape_t RAM_SHAPE[RAM_SHAPES] = '{
      '{RAM_1RW, 2048, 39},
      '{RAM_1RW, 256, 256},
      '{RAM_1RW, 64, 256},
      '{RAM_1RW, 256, 32},
      '{RAM_1RW, 256, 34},
      '{RAM_1RW, 128, 64},
      '{RAM_1R1W, 128, 64},
      '{RAM_1R1W, 64, 64},
      '{RAM_1R1W, 32, 46}
  };

  function automatic int ram_shape(int depth, int width, ram_port_e port);
    longint best_tiles;
    longint best_bits;
    int best;
    best = -1;
    best_tiles = 0;
    best_bits = 0;
    for (int index = 0; index < RAM_SHAPES; index++) begin
      ram_shape_t shape;
      int rows;
      int cols;
      longint tiles;
      longint bits;
      shape = RAM_SHAPE[index];
      if (shape.port != port) continue;
      rows  = (depth + shape.depth - 1) / shape.depth;
      cols  = (width + shape.width - 1) / shape.width;
      tiles = longint'(rows) * longint'(cols);
      bits  = tiles * longint'(shape.depth * shape.width);
      if (best < 0 || tiles < best_tiles || (tiles == best_tiles && bits < best_bits)) begin
        best = index;
        best_tiles = tiles;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  function automatic logic ram_in_flops(int depth, int width);
    return depth * width <= RAM_FLOP_MAX_BITS;
  endfunction

  // rows of one tile, and tile rows, each with its own enable
  function automatic int ram_tile_depth(int depth, int width, ram_port_e port = RAM_1RW);
    if (ram_in_flops(depth, width)) return depth;
    return RAM_SHAPE[ram_shape(depth, width, port)].depth;
  endfunction

  function automatic int ram_tile_rows(int depth, int width, ram_port_e port = RAM_1RW);
    int tile_depth;
    tile_depth = ram_tile_depth(depth, width, port);
    return (depth + tile_depth - 1) / tile_depth;
  endfunction

  function automatic int ram_tile_addr_w(int depth, int width, ram_port_e port = RAM_1RW);
    int tile_depth;
    tile_depth = ram_tile_depth(depth, width, port);
    return (tile_depth > 1) ? $clog2(tile_depth) : 1;
  endfunction

  function automatic int ram_tile_cols(int depth, int width, ram_port_e port = RAM_1RW);
    int tile_width;
    if (ram_in_flops(depth, width)) return 1;
    tile_width = RAM_SHAPE[ram_shape(depth, width, port)].width;
    return (width + tile_width - 1) / tile_width;
  endfunction

  // Each tile row is driven by control groups of at most RAM_GROUP_TILES
  // tiles, so that no control register drives more macro pins than that.
  localparam int RAM_GROUP_TILES = 4;

  function automatic int ram_row_groups(int depth, int width, ram_port_e port = RAM_1RW);
    return (ram_tile_cols(depth, width, port) + RAM_GROUP_TILES - 1) / RAM_GROUP_TILES;
  endfunction

  function automatic int ram_groups(int depth, int width, ram_port_e port = RAM_1RW);
    return ram_tile_rows(depth, width, port) * ram_row_groups(depth, width, port);
  endfunction

  // key delay line entry; the root fields are valid from STAGE_ROOT + 1 on.
  // route is set when the last pipeline walks a route table for the key.
  typedef struct packed {
    logic                  valid;
    logic                  bad_key;
    logic [EPOCH_W-1:0]    epoch;
    logic                  route;
    logic [NEXT_HOP_W-1:0] default_next_hop;
    logic [NEXT_HOP_W-1:0] fail_next_hop;
    action_t               default_action;
    action_t               fail_action;
    key_t                  key;
  } line_t;

  typedef struct packed {
    logic                      hit;
    logic                      uncorrectable;
    logic [PRIO_W-1:0]         prio;
    logic [RULE_ID_W-1:0]      rule_id;
    logic [ACTION_INDEX_W-1:0] action_index;
  } tree_result_t;

  typedef struct packed {
    logic                 hit;
    logic [PRIO_W-1:0]    prio;
    logic [RULE_ID_W-1:0] rule_id;
    action_t              action;
  } spill_result_t;

  typedef struct packed {
    logic                 valid;
    logic                 two;
    logic [INJ_POS_W-1:0] pos1;
    logic [INJ_POS_W-1:0] pos0;
    logic [LANE_W-1:0]    lane;
  } inj_t;

  typedef struct packed {
    logic                valid;
    logic                uncorrectable;
    logic [MEM_ID_W-1:0] mem_id;
    logic [ROW_W-1:0]    row;
  } ecc_report_t;

  // maintenance network: memory index equals the memory ID, the action memory last
  localparam int MNT_MEMS = MAX_TREES * TREE_MEMS + 1;
  localparam int BURST_TAG_W = 3;
  localparam int BURSTS = 1 << BURST_TAG_W;
  localparam int MNT_CMD_DELAY = 2;
  localparam int MNT_STATUS_DELAY = 2;
  localparam int SCRUB_TURN = 15;

  // one command a cycle from the head; data in the target memory's own layout
  typedef struct packed {
    logic                      valid;
    logic                      scrub;
    logic [MEM_ID_W-1:0]       mem_id;
    logic [ROW_W-1:0]          row;
    inj_t                      inj;
    logic [MAX_ROW_DATA_W-1:0] data;
  } mnt_cmd_t;

  typedef struct packed {
    logic landed;
    logic scrub_corrected;
    logic scrub_uncorrectable;
    logic scrub_freed;
  } mnt_status_t;

  typedef struct packed {
    logic                valid;
    logic [MEM_ID_W-1:0] mem_id;
    logic [ROW_W-1:0]    row;
  } scrub_cmd_t;

  typedef struct packed {
    logic                      valid;
    logic [MEM_ID_W-1:0]       mem_id;
    logic [ROW_W-1:0]          row;
    logic [BURST_TAG_W-1:0]    tag;
    logic [MAX_ROW_DATA_W-1:0] data;
  } img_row_t;

  typedef struct packed {
    logic                 armed;
    logic [MEM_ID_W-1:0]  mem_id;
    logic                 two;
    logic [INJ_POS_W-1:0] pos1;
    logic [INJ_POS_W-1:0] pos0;
    logic [LANE_W-1:0]    lane;
  } inj_arm_t;

  // one-hot lowest set bit, by a prefix or of log depth; x & (~x + 1) maps to a
  // carry chain as long as the vector and missed the clock at 65 bits
  localparam int PICK_W = 128;

  function automatic logic [PICK_W-1:0] lowest_one(logic [PICK_W-1:0] bits);
    logic [PICK_W-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < PICK_W; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  // Sum and carry out of a + b + carry, by a Kogge-Stone carry tree, because
  // synthesis maps + to a ripple chain. Narrower operands are zero-extended
  // and the unused upper bits fall away in synthesis.
  localparam int SUM_MAX_W = 64;

  function automatic logic [SUM_MAX_W:0] prefix_add(logic [SUM_MAX_W-1:0] a,
                                                    logic [SUM_MAX_W-1:0] b, logic carry);
    logic [SUM_MAX_W-1:0] propagate;
    logic [SUM_MAX_W-1:0] group_generate;
    logic [SUM_MAX_W-1:0] group_propagate;
    propagate = a ^ b;
    group_generate = a & b;
    group_generate[0] = group_generate[0] | (propagate[0] & carry);
    group_propagate = propagate;
    for (int shift = 1; shift < SUM_MAX_W; shift = shift * 2) begin
      group_generate  = group_generate | (group_propagate & (group_generate << shift));
      group_propagate = group_propagate & (group_propagate << shift);
    end
    return {group_generate[SUM_MAX_W-1], propagate ^ {group_generate[SUM_MAX_W-2:0], carry}};
  endfunction

  // memories present in a build, by memory ID
  function automatic logic mnt_mem_exists(int index, int trees, int leaf_size);
    int pipeline;
    int local_index;
    if (index == int'(MEM_ID_ACTION)) return 1'b1;
    if (index >= MAX_TREES * TREE_MEMS) return 1'b0;
    pipeline = index / TREE_MEMS;
    local_index = index % TREE_MEMS;
    return pipeline < trees && (local_index < LOCAL_LEAF0 || local_index - LOCAL_LEAF0 < leaf_size);
  endfunction

  function automatic logic [MNT_MEMS-1:0] mnt_present(int trees, int leaf_size);
    logic [MNT_MEMS-1:0] present;
    for (int index = 0; index < MNT_MEMS; index++) begin
      present[index] = mnt_mem_exists(index, trees, leaf_size);
    end
    return present;
  endfunction

  // error reports by memory ID: the memories of the network, then the meter banks
  localparam int ECC_IDS = int'(MEM_ID_METER) + MAX_LANES * MAX_LANES;

  function automatic logic meter_bank_exists(int index, int lanes);
    return index >= int'(MEM_ID_METER) && index - int'(MEM_ID_METER) < meter_banks(lanes);
  endfunction

  // reports that can arrive in one cycle: a key read of every copy and a scrub
  // read of every memory, and one from each meter bank
  function automatic int ecc_reports(int lanes);
    return (lanes + 1) * MNT_MEMS + meter_banks(lanes);
  endfunction

  // region and commit control
  typedef enum logic [1:0] {
    REGION_FREE     = 2'd0,
    REGION_ACTIVE   = 2'd1,
    REGION_DRAINING = 2'd2,
    REGION_RETIRING = 2'd3
  } region_state_e;

  typedef struct packed {
    logic [ROW_W-1:0] last;
    logic [ROW_W-1:0] first;
  } bounds_t;

  localparam bounds_t BOUNDS_EMPTY = '{first: 16'd1, last: 16'd0};

  typedef enum logic [3:0] {
    COMMIT_OK          = 4'd0,
    COMMIT_NOT_ARMED   = 4'd1,
    COMMIT_REGION_BUSY = 4'd2,
    COMMIT_ROWS_PENDING = 4'd3,
    COMMIT_BAD_PROFILE = 4'd4,
    COMMIT_BAD_MASK    = 4'd5,
    COMMIT_ROUTE_CONFLICT = 4'd6,
    COMMIT_BAD_TABLE   = 4'd7
  } commit_code_e;

  // a route commit names one route table; profile, mask and spill flag are zero
  typedef struct packed {
    logic                     valid;
    logic                     route;
    logic [ROUTE_TABLE_W-1:0] route_table;
    logic [PROFILE_W-1:0]     profile;
    logic [MAX_TREES-1:0]     tree_mask;
    logic                     spill;
  } commit_req_t;

  typedef struct packed {
    logic                     route;
    logic [ROUTE_TABLE_W-1:0] route_table;
    logic [PROFILE_W-1:0]     profile;
  } commit_query_t;

  typedef struct packed {
    logic         valid;
    commit_code_e code;
  } commit_rsp_t;

  typedef struct packed {
    logic                     valid;
    logic                     route;
    logic [ROUTE_TABLE_W-1:0] route_table;
    logic [PROFILE_W-1:0]     profile;
    logic [MAX_TREES-1:0]     tree_mask;
    logic                     spill;
    logic [EPOCH_W-1:0]       epoch;
  } commit_evt_t;

  typedef struct packed {
    logic                armed;
    logic                shadow_valid;
    logic [REGION_W-1:0] shadow_region;
    logic                active_valid;
    logic [REGION_W-1:0] active_region;
  } desc_state_t;

  // the route form writes the shadow bank of one route table
  typedef struct packed {
    logic                     valid;
    logic                     route;
    logic [ROUTE_TABLE_W-1:0] route_table;
    logic [PROFILE_W-1:0]     profile;
    logic [TREE_W-1:0]        tree;
    descriptor_t              descriptor;
  } desc_write_t;

  typedef struct packed {
    logic                 valid;
    logic [PROFILE_W-1:0] profile;
    action_t              action;
  } default_write_t;

  typedef struct packed {
    logic    valid;
    action_t action;
  } fail_write_t;

  typedef struct packed {
    logic                 valid;
    logic [PROFILE_W-1:0] profile;
    route_select_t        select;
  } route_select_write_t;

  typedef struct packed {
    logic                  valid;
    logic [PROFILE_W-1:0]  profile;
    logic [NEXT_HOP_W-1:0] next_hop;
  } next_hop_write_t;

  typedef struct packed {
    logic                  valid;
    logic [NEXT_HOP_W-1:0] next_hop;
  } fail_hop_write_t;

  typedef struct packed {
    logic                 valid;
    logic [TREE_W-1:0]    pipeline;
    logic [REGION_W-1:0]  region;
    mem_e                 mem;
    bounds_t              bounds;
  } bounds_write_t;

  typedef struct packed {
    logic                     valid;
    logic [SPILL_INDEX_W-1:0] entry;
    logic [PROFILE_W-1:0]     owner;
    spill_entry_t             data;
  } spill_load_t;

  typedef struct packed {
    logic                     valid;
    logic [SPILL_INDEX_W-1:0] entry;
  } spill_disarm_t;

  // oldest key between the root stage and the last memory read
  typedef struct packed {
    logic [EPOCH_W-1:0] root_epoch;
    logic               busy;
    logic [EPOCH_W-1:0] oldest_epoch;
  } drain_t;

  // true when epoch a is older than epoch b
  function automatic logic epoch_older(logic [EPOCH_W-1:0] a, logic [EPOCH_W-1:0] b);
    logic [EPOCH_W-1:0] difference;
    difference = a - b;
    return difference[EPOCH_W-1];
  endfunction

  // events counted by the control registers
  typedef struct packed {
    logic key;
    logic result;
    logic hit;
    logic spill_hit;
    logic miss;
    logic uncorrectable;
    logic bad_key;
    logic route_hit;
    logic route_miss;
    logic green;
    logic yellow;
    logic red;
  } result_events_t;

  typedef struct packed {
    logic                 valid;
    logic [RULE_ID_W-1:0] rule_id;
    logic [15:0]          frame_length;
  } stats_event_t;

  // axi responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // control register offsets
  localparam int CSR_ADDR_W = 16;
  localparam logic [15:0] CSR_ID = 16'h0000;
  localparam logic [15:0] CSR_CONFIG0 = 16'h0004;
  localparam logic [15:0] CSR_CONFIG1 = 16'h0008;
  localparam logic [15:0] CSR_STATUS = 16'h0010;
  localparam logic [15:0] CSR_INT_STATUS = 16'h0020;
  localparam logic [15:0] CSR_INT_ENABLE = 16'h0024;
  localparam logic [15:0] CSR_FAIL_ACTION = 16'h0030;
  localparam logic [15:0] CSR_FAIL_NEXT_HOP = 16'h0034;
  localparam logic [15:0] CSR_COMMIT = 16'h0040;
  localparam logic [15:0] CSR_COMMIT_STATUS = 16'h0044;
  localparam logic [15:0] CSR_DESC_DATA0 = 16'h0050;
  localparam logic [15:0] CSR_DESC_DATA1 = 16'h0054;
  localparam logic [15:0] CSR_DESC_WRITE = 16'h0058;
  localparam logic [15:0] CSR_REGION_SELECT = 16'h0060;
  localparam logic [15:0] CSR_REGION_BOUNDS = 16'h0064;
  localparam logic [15:0] CSR_REGION_STATE = 16'h0068;
  localparam logic [15:0] CSR_SPILL_STAGE = 16'h0080;
  localparam logic [15:0] CSR_SPILL_LOAD = 16'h00C0;
  localparam logic [15:0] CSR_SPILL_DISARM = 16'h00C4;
  localparam logic [15:0] CSR_SPILL_SELECT = 16'h00C8;
  localparam logic [15:0] CSR_SPILL_STATE = 16'h00CC;
  localparam logic [15:0] CSR_DEFAULT_ACTION = 16'h0100;
  localparam logic [15:0] CSR_COUNTERS = 16'h0200;
  localparam logic [15:0] CSR_SCRUB_CONTROL = 16'h0300;
  localparam logic [15:0] CSR_SCRUB_PASSES = 16'h0304;
  localparam logic [15:0] CSR_INJECT = 16'h0310;
  localparam logic [15:0] CSR_INJECT_POS = 16'h0314;
  localparam logic [15:0] CSR_CORR_LAST = 16'h0320;
  localparam logic [15:0] CSR_UE_LOG = 16'h0330;
  localparam logic [15:0] CSR_UE_LOG_STATUS = 16'h0334;
  localparam logic [15:0] CSR_STATS_CMD = 16'h0400;
  localparam logic [15:0] CSR_STATS_STATUS = 16'h0404;
  localparam logic [15:0] CSR_STATS_PACKETS = 16'h0408;
  localparam logic [15:0] CSR_STATS_BYTES_LO = 16'h040C;
  localparam logic [15:0] CSR_STATS_BYTES_HI = 16'h0410;
  localparam logic [15:0] CSR_STATS_FLAGS = 16'h0414;
  localparam logic [15:0] CSR_ROUTE_SELECT = 16'h0500;
  localparam logic [15:0] CSR_DEFAULT_NEXT_HOP = 16'h0600;
  localparam logic [15:0] CSR_METER_CMD = 16'h0700;
  localparam logic [15:0] CSR_METER_CLASS = 16'h0704;
  localparam logic [15:0] CSR_METER_PEAK_FINISH = 16'h0708;
  localparam logic [15:0] CSR_METER_COMMIT_FINISH = 16'h070C;
  localparam logic [15:0] CSR_METER_APPLY = 16'h0710;
  localparam logic [15:0] CSR_METER_CONTROL = 16'h0714;
  localparam logic [15:0] CSR_METER_SWEEP = 16'h0718;
  // profile k at CSR_METER_PROFILE + k * CSR_METER_PROFILE_STRIDE, k from 1
  localparam logic [15:0] CSR_METER_PROFILE = 16'h0800;
  localparam int CSR_METER_PROFILE_STRIDE = 32;
  localparam logic [15:0] CSR_METER_PEAK_RATE = 16'h0000;
  localparam logic [15:0] CSR_METER_COMMIT_RATE = 16'h0004;
  localparam logic [15:0] CSR_METER_PEAK_BURST = 16'h0008;
  localparam logic [15:0] CSR_METER_COMMIT_BURST = 16'h000C;
  localparam logic [15:0] CSR_METER_PROFILE_CONTROL = 16'h0010;
  localparam logic [15:0] CSR_METER_PEAK_CLOCK = 16'h0014;
  localparam logic [15:0] CSR_METER_COMMIT_CLOCK = 16'h0018;

  // route forms of DESC_WRITE and COMMIT
  localparam int CSR_ROUTE_FORM = 31;
  localparam int CSR_ROUTE_TABLE_LSB = 24;

  localparam logic [31:0] ID_VALUE = 32'h534B_0100;

  // counter index, each at CSR_COUNTERS + 4 * index
  typedef enum logic [3:0] {
    COUNT_KEYS          = 4'd0,
    COUNT_RESULTS       = 4'd1,
    COUNT_HITS          = 4'd2,
    COUNT_SPILL_HITS    = 4'd3,
    COUNT_MISSES        = 4'd4,
    COUNT_UNCORRECTABLE = 4'd5,
    COUNT_BAD_KEYS      = 4'd6,
    COUNT_CORRECTED     = 4'd7,
    COUNT_IMAGE_ERRORS  = 4'd8,
    COUNT_COMMIT_REFUSALS = 4'd9,
    COUNT_LOST_REPORTS  = 4'd10,
    COUNT_ROUTE_HITS    = 4'd11,
    COUNT_ROUTE_MISSES  = 4'd12,
    COUNT_GREEN         = 4'd13,
    COUNT_YELLOW        = 4'd14,
    COUNT_RED           = 4'd15
  } counter_e;

  localparam int COUNTERS = 16;

  // interrupt status bits
  localparam int INT_COMMIT_REFUSED = 0;
  localparam int INT_IMAGE_ERROR = 1;
  localparam int INT_UNCORRECTABLE = 2;
  localparam int INT_LOG_OVERFLOW = 3;
  localparam int INT_STATS_SATURATED = 4;
  localparam int INT_BITS = 5;

  // two keys per clock
  localparam int KEY_KEEP_W = KEY_W / 8;
  localparam int RES_KEEP_W = RES_W / 8;

  // one lane of a beat at stage 1, as received
  typedef struct packed {
    logic valid;
    logic bad_keep;
    key_t key;
  } lane_key_t;

  // the oldest key of two lanes; the lanes share the root epoch, so b's is not read
  // verilator lint_off UNUSEDSIGNAL
  function automatic drain_t drain_join(drain_t a, drain_t b);
    // verilator lint_on UNUSEDSIGNAL
    drain_t joined;
    joined = a;
    joined.busy = a.busy || b.busy;
    if (b.busy && (!a.busy || epoch_older(b.oldest_epoch, a.oldest_epoch))) begin
      joined.oldest_epoch = b.oldest_epoch;
    end
    return joined;
  endfunction

  // maintenance status of one memory after the join of its copies, one copy per lane
  typedef struct packed {
    logic                 landed;
    logic [MAX_LANES-1:0] scrub_corrected;
    logic [MAX_LANES-1:0] scrub_uncorrectable;
    logic                 scrub_freed;
  } mnt_joined_t;

  // image rows that each copy's slot holds, and the head's image credits per memory
  function automatic int mnt_image_depth(int lanes);
    return (lanes > 1) ? 2 : 1;
  endfunction

endpackage
