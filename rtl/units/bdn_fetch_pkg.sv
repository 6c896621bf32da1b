// Types shared by the fetch engine submodules

package bdn_fetch_pkg;

  import bdn_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned QUEUE_W = 5;
  localparam int unsigned LOAD_FIFO_DEPTH = 4;

  typedef enum logic [2:0] {
    READ_HEADER_ROW  = 3'd0,
    READ_FILL        = 3'd1,
    READ_MISS_HEADER = 3'd2,
    READ_MISS_DATA   = 3'd3,
    READ_VERIFY      = 3'd4
  } read_kind_e;

  // One DRAM read as requested from the tracker pool. A fill carries the
  // fault mark written to its tile's index entry after the walk.
  typedef struct packed {
    read_kind_e          kind;
    tile_pos_t           pos;
    tile_header_t        header;
    logic [SECTOR_W-1:0] sector;
    logic [MISS_W-1:0]   entry;
    logic                marked;
    fault_cause_e        mark_cause;
  } read_request_t;

  // One beat or timeout leaving the tracker pool
  typedef struct packed {
    read_kind_e              kind;
    tile_pos_t               pos;
    tile_header_t            header;
    logic [SECTOR_W-1:0]     sector;
    logic [MISS_W-1:0]       entry;
    logic [WORD_INDEX_W-1:0] beat;
    logic                    has_data;
    logic                    beat_error;
    logic                    last;
    logic                    failed;
    fault_cause_e            cause;
    logic                    marked;
    fault_cause_e            mark_cause;
    logic [WORD_W-1:0]       data;
  } read_event_t;

  // End of a prefetch fill, waiting for its last word to reach the ring
  typedef struct packed {
    tile_pos_t           pos;
    logic                failed;
    fault_cause_e        cause;
    logic [SECTOR_W-1:0] sector;
    tile_header_t        header;
    logic                carried;
    logic                marked;
    fault_cause_e        mark_cause;
  } fill_end_t;

  // End of a prefetch fill, broadcast to merged requests
  typedef struct packed {
    tile_pos_t    pos;
    logic         failed;
    fault_cause_e cause;
  } fill_done_t;

  // Demand request waiting in the dispatch queue
  typedef struct packed {
    tile_pos_t           pos;
    tile_header_t        header;
    logic [SECTOR_W-1:0] sector;
    load_source_e        source;
    fault_cause_e        cause;
    logic                wait_fill;
  } queue_entry_t;

  // Retire marker progress: requests still queued ahead of it, their loads,
  // then the free
  typedef enum logic [1:0] {
    RETIRE_AHEAD = 2'd0,
    RETIRE_LOADS = 2'd1,
    RETIRE_FREE  = 2'd2
  } retire_stage_e;

  // Miss buffer entry as seen by the dispatch queue head
  typedef struct packed {
    logic         ready;
    logic         failed;
    fault_cause_e cause;
    tile_header_t header;
  } miss_status_t;

  // Record load still owed to a decompressor
  typedef struct packed {
    logic              miss;
    logic [MISS_W-1:0] entry;
  } load_owed_t;

  // Miss buffer stream into one decompressor
  typedef struct packed {
    logic [MISS_W-1:0]    entry;
    logic [SECTORS_W-1:0] sectors;
  } stream_request_t;

endpackage
