// Shared types and constants of the memory-bandwidth regulator
package crl_mbr_pkg;

  // AXI buses
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned PART_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Default sizes, parameters of the top
  localparam int unsigned DEFAULT_ID_W = 10;
  localparam int unsigned DEFAULT_PARTS = 16;
  localparam int unsigned DEFAULT_READ_DEPTH = 4;
  localparam int unsigned DEFAULT_WRITE_DEPTH = 4;

  // Outstanding requests downstream, counted per channel by ID hash
  localparam int unsigned HASH_W = 4;
  localparam int unsigned HASHES = 1 << HASH_W;
  localparam int unsigned PENDING_W = 8;

  // Token buckets: sign, 12 integer and 12 fraction bits
  localparam int unsigned FRAC_W = 12;
  localparam int unsigned LEVEL_W = 25;
  localparam int unsigned RATE_W = 14;
  localparam int unsigned BURST_W = 12;
  localparam int unsigned COUNT_W = 32;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HASH_W-1:0] hash_t;

  localparam level_t BEAT = level_t'(1) <<< FRAC_W;
  localparam level_t LEVEL_FLOOR = -(level_t'(2) <<< FRAC_W);
  localparam level_t PORT_BURST = level_t'(4) <<< FRAC_W;

  // Reset values of the rate registers
  localparam rate_t MIN_RATE_RESET = '0;
  localparam rate_t MAX_RATE_RESET = rate_t'(2) << FRAC_W;
  localparam rate_t PORT_RATE_RESET = rate_t'(2) << FRAC_W;
  localparam burst_t BURST_RESET = burst_t'(64);

  // Identification
  localparam logic [31:0] MBR_ID = 32'h4D42_5247;
  localparam logic [31:0] MBR_VERSION = 32'h0001_0000;

  // Issue class of a partition, lowest value first
  typedef enum logic [1:0] {
    CLASS_0    = 2'd0,
    CLASS_1    = 2'd1,
    CLASS_2    = 2'd2,
    CLASS_NONE = 2'd3
  } class_e;

  // Address channel fields that travel with a request, ID apart
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
    logic [PART_W-1:0] user;
  } addr_fields_t;

  // Write beat as held in the beat RAM
  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } write_beat_t;

  // Error slot report to the registers
  typedef struct packed {
    logic              write;
    logic [ADDR_W-1:0] addr;
  } error_report_t;

  // ID hash for the outstanding counts and the error slots: the ID folded into four bits
  function automatic hash_t id_hash(input logic [31:0] id);
    hash_t folded;
    folded = '0;
    for (int k = 0; k < 32; k += HASH_W) folded ^= hash_t'(id >> k);
    return folded;
  endfunction

endpackage
