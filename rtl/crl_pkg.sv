// Shared types and constants of the Corrie-LLC slice
package crl_pkg;

  // Upstream and downstream buses
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned MEM_ID_W = 6;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Cache geometry
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned MAX_SETS = 2048;
  localparam int unsigned MAX_SET_W = 11;
  localparam int unsigned RRPV_W = 2;
  localparam int unsigned OCC_W = 16;

  // Requesters
  localparam int unsigned PARTS = 16;
  localparam int unsigned PART_W = 4;
  localparam int unsigned CORES = 16;
  localparam int unsigned CORE_W = 4;
  localparam int unsigned SIG_W = 14;
  localparam int unsigned LEVEL_W = 3;

  // Tracking resources
  localparam int unsigned MAX_MSHRS = 48;
  localparam int unsigned MSHR_W = 6;
  localparam int unsigned MSHR_TARGETS = 4;
  localparam int unsigned TARGET_CNT_W = 3;
  localparam int unsigned PREFETCH_MSHR_MAX = 12;
  localparam int unsigned WBB_ENTRIES = 16;
  localparam int unsigned WBB_W = 4;
  localparam int unsigned WBB_PART_MAX = 12;
  localparam int unsigned WBB_WALK_MAX = 4;
  localparam int unsigned FILL_SLOTS = 4;
  localparam int unsigned FILL_W = 2;
  localparam int unsigned TABLE_ENTRIES = 32;
  localparam int unsigned TABLE_W = 5;
  localparam int unsigned TRACKERS = 128;
  localparam int unsigned TRACKER_W = 7;
  localparam int unsigned TRACKER_PART_MIN = 4;
  localparam int unsigned BANK_QUEUE_DEPTH = 4;
  localparam int unsigned WAIT_INDEX_W = 6;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [DATA_W-1:0] line_data_t;
  typedef logic [STRB_W-1:0] line_strb_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [MAX_SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [RRPV_W-1:0] rrpv_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [CORE_W-1:0] core_t;
  typedef logic [SIG_W-1:0] sig_t;
  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [WBB_W-1:0] wbb_idx_t;
  typedef logic [FILL_W-1:0] fill_idx_t;
  typedef logic [TABLE_W-1:0] table_idx_t;
  typedef logic [TRACKER_W-1:0] tracker_idx_t;
  typedef logic [OCC_W-1:0] occupancy_t;

  // AxUSER layout, partition in the low bits
  typedef struct packed {
    logic  join_build;
    logic  stash;
    logic  prefetch;
    sig_t  signature;
    core_t core;
    part_t part;
  } axi_user_t;

  localparam int unsigned USER_W = $bits(axi_user_t);

  // Address channel request as held in a skid register of the ingress
  typedef struct packed {
    axi_id_t          id;
    line_addr_t       line;
    logic [LEN_W-1:0] len;
    axi_user_t        user;
  } upstream_req_t;

  // Write data as held by the request table, MSHR targets and the WBB
  typedef struct packed {
    line_strb_t strb;
    line_data_t data;
  } write_line_t;

  // Per-way state word of one set in the state RAM
  typedef struct packed {
    logic  reuse;
    logic  dirty;
    rrpv_t rrpv;
  } way_state_t;

  typedef way_state_t [WAYS-1:0] set_state_t;

  // Ingress to tag pipeline
  typedef enum logic [1:0] {
    REQ_READ,
    REQ_PREFETCH,
    REQ_WRITE
  } req_kind_e;

  typedef struct packed {
    table_idx_t   entry;
    req_kind_e    kind;
    logic         full_line;
    logic         no_strobe;
    logic         stash;
    logic         join_build;
    line_addr_t   line;
    part_t        part;
    core_t        core;
    sig_t         signature;
    tracker_idx_t tracker;
  } issue_op_t;

  typedef enum logic [2:0] {
    WAIT_NONE,
    WAIT_MSHR_ANY,
    WAIT_MSHR_IDX,
    WAIT_WBB_ANY,
    WAIT_WBB_IDX,
    WAIT_FILL_IDX,
    WAIT_FILL_ANY,
    WAIT_BANK
  } wait_kind_e;

  typedef struct packed {
    table_idx_t              entry;
    logic                    done;
    wait_kind_e              wait_kind;
    logic [WAIT_INDEX_W-1:0] wait_index;
  } t3_result_t;

  // Read tracker allocation at acceptance
  typedef struct packed {
    axi_id_t          id;
    part_t            part;
    logic             error;
    logic [LEN_W-1:0] len;
  } tracker_alloc_t;

  // Read data returned to the response unit
  typedef struct packed {
    tracker_idx_t tracker;
    logic         error;
    line_data_t   data;
  } read_data_t;

  // Tag pipeline to MSHR file
  typedef enum logic {
    MSHR_ALLOC,
    MSHR_MERGE
  } mshr_cmd_e;

  typedef struct packed {
    mshr_cmd_e    cmd;
    mshr_idx_t    index;
    line_addr_t   line;
    set_t         set;
    way_t         way;
    logic         no_allocate;
    logic         prefetch;
    logic         promote;
    part_t        part;
    core_t        core;
    logic         read_target;
    logic         write_target;
    tracker_idx_t tracker;
    write_line_t  wdata;
  } mshr_cmd_t;

  typedef struct packed {
    logic                    valid;
    line_addr_t              line;
    way_t                    way;
    logic                    no_allocate;
    logic                    open;
    logic                    has_read;
    logic [TARGET_CNT_W-1:0] targets;
    logic                    prefetch;
    part_t                   part;
    core_t                   core;
  } mshr_status_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    way_t       way;
    logic       no_allocate;
  } fill_status_t;

  // Internal invalidate after an error fill
  typedef struct packed {
    line_addr_t line;
    set_t       set;
    way_t       way;
    fill_idx_t  slot;
  } invalidate_req_t;

  // Fill slot to data banks
  typedef struct packed {
    set_t       set;
    way_t       way;
    line_data_t data;
  } fill_write_t;

  // Tag pipeline to data banks; actions run in field order
  typedef struct packed {
    set_t         set;
    way_t         way;
    logic         victim_read;
    wbb_idx_t     victim_entry;
    logic         data_read;
    tracker_idx_t tracker;
    logic         data_write;
    logic         full_line;
    write_line_t  wdata;
    logic         marker;
    mshr_idx_t    marker_mshr;
  } bank_req_t;

  // Victim line from a bank to the WBB
  typedef struct packed {
    wbb_idx_t   entry;
    line_data_t data;
  } victim_data_t;

  // Tag pipeline to WBB
  typedef enum logic [1:0] {
    WBB_NONE,
    WBB_MERGE,
    WBB_CANCEL,
    WBB_READ
  } wbb_action_e;

  typedef struct packed {
    logic         alloc;
    logic         alloc_data;
    line_addr_t   alloc_line;
    part_t        alloc_part;
    wbb_action_e  action;
    wbb_idx_t     action_entry;
    tracker_idx_t tracker;
    write_line_t  wdata;
    logic         walk;
    logic         held;
  } wbb_cmd_t;

  typedef enum logic [1:0] {
    WBB_FREE,
    WBB_RESERVED,
    WBB_DATA,
    WBB_SENT
  } wbb_state_e;

  typedef struct packed {
    wbb_state_e state;
    line_addr_t line;
    logic       full;
  } wbb_status_t;

  // Error write-through from a fill slot to the WBB
  typedef struct packed {
    line_addr_t  line;
    part_t       part;
    write_line_t wdata;
  } write_through_t;

  // Statistics events from T3
  typedef struct packed {
    logic  valid;
    part_t part;
    logic  hit;
    logic  miss;
    logic  eviction;
    logic  writeback;
  } stat_event_t;

  // Configuration from the register file
  typedef struct packed {
    logic [PARTS-1:0][WAYS-1:0]   way_mask;
    logic [PARTS-1:0][OCC_W-1:0]  min_lines;
    logic [PARTS-1:0][OCC_W-1:0]  max_lines;
    logic [PARTS-1:0][MSHR_W-1:0] mshr_reserve;
    logic [PARTS-1:0][3:0]        weight;
    part_t                        stash_part;
    logic                         join_enable;
    part_t                        join_part;
  } config_t;

  // Maintenance commands
  typedef enum logic [1:0] {
    MAINT_NONE,
    MAINT_CLEAN,
    MAINT_INVALIDATE,
    MAINT_FLUSH
  } maint_kind_e;

  typedef enum logic [1:0] {
    SCOPE_LINE,
    SCOPE_PART,
    SCOPE_ALL
  } maint_scope_e;

  // One visit of one set by the maintenance engine. Only lines in the listed ways are
  // handled: every way at a set's first visit, one way for a line command, and after that
  // the recorded ways that are left.
  typedef struct packed {
    maint_kind_e  kind;
    maint_scope_e scope;
    set_t         set;
    part_t        part;
    way_mask_t    ways;
    logic         first;
  } maint_op_t;

  // Outcome of a maintenance op that left T3
  typedef struct packed {
    logic      decided;
    way_mask_t pending;
    logic      wbb_wait;
  } maint_report_t;

  // Tag write from T4, watched by the maintenance engine
  typedef struct packed {
    logic      valid;
    set_t      set;
    way_mask_t ways;
  } tag_write_t;

  // WBB entries of the walk
  typedef struct packed {
    logic     room;
    logic     held;
    wbb_idx_t held_entry;
    part_t    held_part;
  } walk_wbb_t;

  typedef struct packed {
    logic  claim;
    part_t claim_part;
    logic  give_back;
  } walk_claim_t;

  // Way match and allocation choice of one op, made in T2 and checked in T3
  typedef struct packed {
    logic       hit;
    way_t       hit_way;
    logic       hit_reuse;
    logic       hit_prefetched;
    part_t      hit_owner;
    sig_t       hit_signature;
    core_t      hit_core;
    part_t      alloc_part;
    logic       allowed_any;
    logic       victim_found;
    way_t       victim_way;
    logic       victim_valid;
    logic       victim_dirty;
    logic       victim_reuse;
    part_t      victim_owner;
    sig_t       victim_signature;
    line_addr_t victim_line;
    rrpv_t      insert_rrpv;
    set_state_t aged_state;
  } tag_choice_t;

  // Allocation settings of one op, taken from the configuration in T1 for its T2 choice
  typedef struct packed {
    part_t            part;
    logic [PARTS-1:0] part_one_hot;
    way_mask_t        ways;
    logic             join_active;
    logic             join_build;
    logic [PARTS-1:0] join_one_hot;
    way_mask_t        join_ways;
  } alloc_setting_t;

  // Partition that owns a line allocated by an op: the join partition for a join build, the
  // stash partition for a stash write, else the requester's
  // verilator lint_off UNUSEDSIGNAL
  function automatic part_t alloc_part_of(input issue_op_t op, input config_t settings,
                                          input logic join_built);
    if (join_built && settings.join_enable && op.join_build) begin
      return settings.join_part;
    end else if (op.kind == REQ_WRITE && op.stash) begin
      return settings.stash_part;
    end
    return op.part;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [BANK_W-1:0] bank_of(input set_t set);
    return set[BANK_W-1:0];
  endfunction

  // Response unit and data banks
  localparam int unsigned BANK_WORD_W = MAX_SET_W - BANK_W + WAY_W;

  typedef logic [TRACKERS-1:0] tracker_mask_t;
  typedef logic [BANK_WORD_W-1:0] bank_word_t;

  // Beat on its way to the upstream R channel
  typedef struct packed {
    tracker_idx_t tracker;
    part_t        part;
    axi_id_t      id;
    logic [1:0]   resp;
    logic         last;
    line_data_t   data;
  } r_beat_t;

  // Bank request in the result stage, with the line read for it
  typedef struct packed {
    logic         victim;
    wbb_idx_t     victim_entry;
    logic         read;
    tracker_idx_t tracker;
    logic         marker;
    mshr_idx_t    marker_mshr;
    line_data_t   data;
  } bank_result_t;

  // Insertion predictor: eight 3-bit counters in each word of two 2048-word copies
  localparam int unsigned PRED_FOLD_W = 10;
  localparam int unsigned PRED_INDEX_W = PART_W + PRED_FOLD_W;
  localparam int unsigned PRED_COUNTER_W = 3;
  localparam int unsigned PRED_PER_WORD = 8;
  localparam int unsigned PRED_WORDS = (1 << PRED_INDEX_W) / PRED_PER_WORD;

  localparam int unsigned PRED_SLOT_W = $clog2(PRED_PER_WORD);
  localparam int unsigned PRED_ADDR_W = PRED_INDEX_W - PRED_SLOT_W;

  typedef logic [PRED_ADDR_W-1:0] pred_addr_t;
  typedef logic [PRED_SLOT_W-1:0] pred_slot_t;
  typedef logic [PRED_COUNTER_W-1:0] pred_counter_t;
  typedef logic [PRED_PER_WORD-1:0][PRED_COUNTER_W-1:0] pred_word_t;

  // Eight neighbouring counters share a RAM word
  typedef struct packed {
    pred_addr_t addr;
    pred_slot_t slot;
  } pred_index_t;

  // The partition sits above the signature fold, so partitions never share a counter
  function automatic pred_index_t pred_index(input part_t part, input sig_t signature);
    return {part, signature[PRED_FOLD_W-1:0] ^ PRED_FOLD_W'(signature[SIG_W-1:PRED_FOLD_W])};
  endfunction

  // Prefetch feedback
  localparam int unsigned FEEDBACK_COUNT_W = 16;
  localparam int unsigned FEEDBACK_FILTER_BITS = 256;
  localparam int unsigned FEEDBACK_HASH_W = 8;
  localparam int unsigned FEEDBACK_PERCENT_W = 7;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [FEEDBACK_COUNT_W-1:0] feedback_count_t;
  typedef logic [FEEDBACK_PERCENT_W-1:0] percent_t;
  typedef logic [FEEDBACK_HASH_W-1:0] filter_index_t;

  localparam level_t LEVEL_MAX = '1;

  // Feedback events, one set per T3 decision
  typedef struct packed {
    core_t      core;
    line_addr_t line;
    logic       prefetch_alloc;
    logic       victim_valid;
    line_addr_t victim_line;
    logic       demand_miss;
    logic       used;
    core_t      used_core;
    logic       late;
    core_t      late_core;
  } feedback_event_t;

  // Feedback settings from the register file, ratios in percent
  typedef struct packed {
    logic [31:0] interval;
    percent_t    accuracy_low;
    percent_t    accuracy_high;
    percent_t    late_high;
    percent_t    pollution_high;
    level_t      min_level;
  } feedback_config_t;

  // Last interval's counts and the level last sent, per core
  typedef struct packed {
    feedback_count_t fills;
    feedback_count_t used;
    feedback_count_t late;
    feedback_count_t pollution;
    level_t          level;
  } feedback_status_t;

  // Bloom filter hashes, two XOR folds of the line address
  function automatic filter_index_t filter_hash_a(input line_addr_t line);
    filter_index_t hash;
    hash = '0;
    for (int bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      hash[bit_index%FEEDBACK_HASH_W] ^= line[bit_index];
    end
    return hash;
  endfunction

  // Folded into nine bits, then the ninth bit onto bit 0
  function automatic filter_index_t filter_hash_b(input line_addr_t line);
    logic [FEEDBACK_HASH_W:0] wide;
    wide = '0;
    for (int bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      wide[bit_index%(FEEDBACK_HASH_W+1)] ^= line[bit_index];
    end
    return wide[FEEDBACK_HASH_W-1:0] ^ FEEDBACK_HASH_W'(wide[FEEDBACK_HASH_W]);
  endfunction

endpackage
