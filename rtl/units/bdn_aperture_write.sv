// Write half of the codec aperture. Each AW is decoded when it reaches the
// head of its queue, then its W beats are collected into one of two tile
// buffers, and a tile goes to the compressor only after all its strobes were
// seen set. A burst that fails a rule drops its data and sends one
// invalidation per in-frame tile it touched, and its B response is held until
// every transfer of the burst has been taken by the compressor.

module bdn_aperture_write
  import bdn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic          [CODEC_ID_W-1:0] s_axi_awid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits above the aperture are ignored
    input  logic          [APT_ADDR_W-1:0] s_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [           7:0] s_axi_awlen,
    input  logic          [           2:0] s_axi_awsize,
    input  logic          [           1:0] s_axi_awburst,
    input  logic                           s_axi_awvalid,
    output logic                           s_axi_awready,
    input  logic          [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic          [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                           s_axi_wvalid,
    output logic                           s_axi_wready,
    output logic          [CODEC_ID_W-1:0] s_axi_bid,
    output logic          [           1:0] s_axi_bresp,
    output logic                           s_axi_bvalid,
    input  logic                           s_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame fields are used here
    input  job_desc_t                      job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           burst_accept,
    input  logic                           burst_hold,
    output logic                           apt_cmp_valid,
    output tile_xfer_t                     apt_cmp_xfer,
    input  logic                           cmp_apt_ready,
    output logic                           apt_job_tile_valid,
    output tile_pos_t                      apt_job_tile_pos,
    output logic                           apt_job_fault_valid,
    output fault_record_t                  apt_job_fault,
    input  logic                           job_apt_fault_ready,
    output logic                           write_idle
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned COMMAND_DEPTH = 4;
  localparam int unsigned RESPONSE_DEPTH = 4;
  localparam int unsigned FAULT_DEPTH = 2;
  // A burst pushes at most 64 commands and at most four bursts can follow a
  // response that waits for BREADY, so the release distance stays below 512
  localparam int unsigned MARK_W = 10;
  localparam int unsigned TILE_INDEX_W = 7;
  localparam int unsigned OFFSET_W = APT_ROW_LSB;
  localparam int unsigned BYTE_W = 17;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  typedef struct packed {
    logic [CODEC_ID_W-1:0] id;
    logic [APT_SURFACE_BIT:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic accept;
  } aw_entry_t;

  typedef struct packed {
    tile_pos_t pos;
    logic invalidate;
    logic slot;
  } command_t;

  typedef struct packed {
    logic [CODEC_ID_W-1:0] id;
    logic [1:0] resp;
    logic [MARK_W-1:0] mark;
  } response_t;

  typedef enum logic [1:0] {
    BURST_IDLE,
    BURST_SETUP,
    BURST_DATA,
    BURST_RESPOND
  } burst_state_e;

  logic awake_q;

  // Address queue
  aw_entry_t aw_push_entry;
  aw_entry_t aw_head;
  logic aw_push_ready;
  logic aw_head_valid;
  logic aw_pop;

  // Decode of the queue head
  logic head_surface;
  logic head_plane;
  logic [ROW_W-1:0] head_row;
  logic [OFFSET_W-1:0] head_offset;
  logic [TILE_INDEX_W-1:0] head_start_tile;
  logic head_tile_aligned;
  logic head_len_ok;
  logic [8:0] head_beats;
  logic [5:0] head_tiles;
  logic [ROW_W:0] head_plane_rows;
  logic head_row_ok;
  logic [TILE_INDEX_W:0] head_end_tile;
  logic head_legal;
  logic [BYTE_W-1:0] head_size_mask;
  logic [BYTE_W-1:0] head_bytes;
  logic [BYTE_W-1:0] head_first_byte;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the 128-byte unit of the last byte matters
  logic [BYTE_W-1:0] head_last_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  // Burst being processed
  burst_state_e state_q;
  logic [CODEC_ID_W-1:0] burst_id_q;
  logic burst_accept_q;
  logic burst_legal_q;
  logic burst_in_frame_q;
  logic burst_plane_q;
  logic [ROW_W-1:0] burst_row_q;
  logic [COL_W-1:0] burst_start_tile_q;
  logic [5:0] burst_tiles_q;
  logic [8:0] burst_beats_q;
  // Byte range in 128-byte units
  logic [6:0] burst_first_unit_q;
  logic [BYTE_W-8:0] burst_last_unit_q;
  logic [8:0] beats_left_q;
  logic drop_q;
  logic error_q;
  logic [5:0] tile_index_q;
  logic [3:0] tile_beat_q;
  logic depth10_q;

  // Invalidation walk
  logic [6:0] walk_left_q;
  logic [6:0] walk_index_q;
  logic [6:0] walk_count_q;
  logic [COL_W-1:0] walk_base_q;
  logic walk_push;

  // Range of an illegal burst inside the frame
  logic [TILE_INDEX_W-1:0] range_first_tile;
  logic [TILE_INDEX_W-1:0] range_last_tile;
  logic [TILE_INDEX_W-1:0] range_clip_tile;
  logic [TILE_INDEX_W-1:0] width_last_tile;
  logic range_any;
  logic [6:0] range_count;

  // Beats
  logic w_fire;
  logic strobe_ok;
  logic tile_end;
  logic [3:0] tile_last_beat;
  logic strobe_fail;
  logic data_push;

  // Tile buffers
  logic [1:0] slot_busy_q;
  logic fill_slot_q;
  logic [1:0][TILE_XFERS-1:0][1:0][BEAT_SAMPLES/2-1:0][SAMPLE_W-1:0] slot_data_q;

  // Commands to the compressor
  command_t command_push_entry;
  command_t command_head;
  logic command_push;
  logic command_push_ready;
  logic command_head_valid;
  logic command_pop;
  logic [2:0] xfer_index_q;
  logic xfer_last;
  logic cmp_fire;
  logic [MARK_W-1:0] pushed_count_q;
  logic [MARK_W-1:0] done_count_q;
  logic [1:0][MARK_W-1:0] release_count_q;
  logic tile_valid_q;
  tile_pos_t tile_pos_q;

  // Responses
  response_t response_push_entry;
  response_t response_head;
  logic response_push;
  logic response_push_ready;
  logic response_head_valid;
  logic [MARK_W-1:0] response_distance;

  // Faults
  fault_record_t fault_push_entry;
  logic fault_push;
  logic fault_push_ready;
  logic [$clog2(FAULT_DEPTH+1)-1:0] fault_count;
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic [$clog2(COMMAND_DEPTH+1)-1:0] command_count;
  logic [$clog2(RESPONSE_DEPTH+1)-1:0] response_count;

  // No AW is taken while reset is asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  // Address queue
  assign s_axi_awready = awake_q && aw_push_ready && !burst_hold;
  assign aw_push_entry = '{
          id: s_axi_awid,
          addr: s_axi_awaddr[APT_SURFACE_BIT:0],
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst,
          accept: burst_accept
      };

  bdn_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s_axi_awvalid && s_axi_awready),
      .push_data (aw_push_entry),
      .push_ready(aw_push_ready),
      .pop_valid (aw_head_valid),
      .pop_data  (aw_head),
      .pop_ready (aw_pop),
      .count     (aw_count)
  );

  // Head decode
  assign head_surface = aw_head.addr[APT_SURFACE_BIT];
  assign head_plane = aw_head.addr[APT_PLANE_BIT];
  assign head_row = aw_head.addr[APT_PLANE_BIT-1:APT_ROW_LSB];
  assign head_offset = aw_head.addr[OFFSET_W-1:0];
  assign head_start_tile = job_desc.depth10 ? {1'b0, head_offset[13:8]} : head_offset[13:7];
  assign head_tile_aligned = job_desc.depth10 ? (head_offset[7:0] == '0) : (head_offset[6:0] == '0);
  assign head_len_ok = job_desc.depth10 ? (aw_head.len[3:0] == 4'hf) : (aw_head.len[2:0] == 3'h7);
  assign head_beats = {1'b0, aw_head.len} + 9'd1;
  assign head_tiles = job_desc.depth10 ? {1'b0, head_beats[8:4]} : head_beats[8:3];
  assign head_plane_rows = head_plane ? {1'b0, job_desc.height_rows[ROW_W:1]} : job_desc.height_rows;
  assign head_row_ok = ({1'b0, head_row} < head_plane_rows);
  assign head_end_tile = {1'b0, head_start_tile} + (TILE_INDEX_W + 1)'(head_tiles);
  assign head_legal = aw_head.accept && !head_surface && head_row_ok &&
      (aw_head.burst == AXI_BURST_INCR) && (aw_head.size == AXI_SIZE_16) &&
      head_tile_aligned && head_len_ok && (head_end_tile <= {1'b0, job_desc.width_tiles});

  // Bytes an illegal burst touches inside its tile row
  assign head_size_mask = BYTE_W'((1 << aw_head.size) - 1);
  assign head_bytes = BYTE_W'(head_beats) << aw_head.size;

  always_comb begin
    head_first_byte = BYTE_W'(head_offset);
    head_last_byte  = (BYTE_W'(head_offset) & ~head_size_mask) + head_bytes - 1'b1;
    if (aw_head.burst == AXI_BURST_FIXED) begin
      head_last_byte = BYTE_W'(head_offset) | head_size_mask;
    end else if (aw_head.burst == AXI_BURST_WRAP) begin
      head_first_byte = BYTE_W'(head_offset) & ~(head_bytes - 1'b1);
      head_last_byte  = head_first_byte + head_bytes - 1'b1;
    end
  end

  // Burst sequencing
  assign aw_pop = (state_q == BURST_IDLE) && aw_head_valid;

  always_comb begin
    logic [6:0] last_clipped;
    last_clipped = (burst_last_unit_q[BYTE_W-8:7] != '0) ? '1 : burst_last_unit_q[6:0];
    range_first_tile = depth10_q ? {1'b0, burst_first_unit_q[6:1]} : burst_first_unit_q;
    range_last_tile = depth10_q ? {1'b0, last_clipped[6:1]} : last_clipped;
    width_last_tile = TILE_INDEX_W'(job_desc.width_tiles) - 1'b1;
    range_clip_tile = (range_last_tile > width_last_tile) ? width_last_tile : range_last_tile;
    range_any = burst_in_frame_q && (job_desc.width_tiles != '0) &&
        (range_first_tile <= width_last_tile);
    range_count = (range_clip_tile - range_first_tile) + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BURST_IDLE;
      burst_id_q <= '0;
      burst_accept_q <= 1'b0;
      burst_legal_q <= 1'b0;
      burst_in_frame_q <= 1'b0;
      burst_plane_q <= 1'b0;
      burst_row_q <= '0;
      burst_start_tile_q <= '0;
      burst_tiles_q <= '0;
      burst_beats_q <= '0;
      burst_first_unit_q <= '0;
      burst_last_unit_q <= '0;
      depth10_q <= 1'b0;
    end else begin
      case (state_q)
        BURST_IDLE: begin
          if (aw_head_valid) begin
            state_q <= BURST_SETUP;
            burst_id_q <= aw_head.id;
            burst_accept_q <= aw_head.accept;
            burst_legal_q <= head_legal;
            burst_in_frame_q <= aw_head.accept && !head_surface && head_row_ok;
            burst_plane_q <= head_plane;
            burst_row_q <= head_row;
            burst_start_tile_q <= head_start_tile[COL_W-1:0];
            burst_tiles_q <= head_tiles;
            burst_beats_q <= head_beats;
            burst_first_unit_q <= head_first_byte[13:7];
            burst_last_unit_q <= head_last_byte[BYTE_W-1:7];
            depth10_q <= job_desc.depth10;
          end
        end
        BURST_SETUP: begin
          if (fault_push_ready) state_q <= BURST_DATA;
        end
        BURST_DATA: begin
          if (beats_left_q == '0 && walk_left_q == '0) state_q <= BURST_RESPOND;
        end
        BURST_RESPOND: begin
          if (response_push_ready) state_q <= BURST_IDLE;
        end
        default: state_q <= BURST_IDLE;
      endcase
    end
  end

  // Beats of the burst
  assign tile_last_beat = depth10_q ? 4'd15 : 4'd7;
  assign s_axi_wready = (state_q == BURST_DATA) && (beats_left_q != '0) &&
      (drop_q || (!slot_busy_q[fill_slot_q] && command_push_ready && fault_push_ready));
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign strobe_ok = (s_axi_wstrb == '1);
  assign tile_end = (tile_beat_q == tile_last_beat);
  assign strobe_fail = w_fire && !drop_q && !strobe_ok;
  assign data_push = w_fire && !drop_q && strobe_ok && tile_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      drop_q <= 1'b0;
      error_q <= 1'b0;
      tile_index_q <= '0;
      tile_beat_q <= '0;
      fill_slot_q <= 1'b0;
    end else begin
      if (state_q == BURST_SETUP && fault_push_ready) begin
        beats_left_q <= burst_beats_q;
        drop_q <= !burst_legal_q;
        error_q <= !burst_legal_q;
        tile_index_q <= '0;
        tile_beat_q <= '0;
      end else if (w_fire) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (strobe_fail) begin
          drop_q  <= 1'b1;
          error_q <= 1'b1;
        end else if (!drop_q) begin
          tile_beat_q <= tile_end ? '0 : tile_beat_q + 1'b1;
          if (tile_end) begin
            tile_index_q <= tile_index_q + 1'b1;
            fill_slot_q  <= !fill_slot_q;
          end
        end
      end
    end
  end

  // Invalidation walk
  assign walk_push = (walk_left_q != '0) && command_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_left_q  <= '0;
      walk_index_q <= '0;
      walk_count_q <= '0;
      walk_base_q  <= '0;
    end else begin
      if (state_q == BURST_SETUP && fault_push_ready) begin
        if (!burst_legal_q && range_any) begin
          walk_left_q  <= range_count;
          walk_index_q <= '0;
          walk_count_q <= range_count;
          walk_base_q  <= range_first_tile[COL_W-1:0];
        end
      end else if (strobe_fail) begin
        // The failing tile and the rest go first, then the tiles already sent
        walk_left_q  <= {1'b0, burst_tiles_q};
        walk_index_q <= {1'b0, tile_index_q};
        walk_count_q <= {1'b0, burst_tiles_q};
        walk_base_q  <= burst_start_tile_q;
      end else if (walk_push) begin
        walk_left_q  <= walk_left_q - 1'b1;
        walk_index_q <= (walk_index_q + 1'b1 == walk_count_q) ? '0 : walk_index_q + 1'b1;
      end
    end
  end

  // Tile buffers
  always_ff @(posedge clk) begin
    if (w_fire && !drop_q && strobe_ok) begin
      for (int i = 0; i < BEAT_SAMPLES / 2; i++) begin
        if (depth10_q) begin
          slot_data_q[fill_slot_q][tile_beat_q[3:1]][tile_beat_q[0]][i] <=
              s_axi_wdata[16*i+6+:SAMPLE_W];
        end else begin
          slot_data_q[fill_slot_q][tile_beat_q[2:0]][0][i] <= {2'b00, s_axi_wdata[8*i+:8]};
          slot_data_q[fill_slot_q][tile_beat_q[2:0]][1][i] <= {2'b00, s_axi_wdata[64+8*i+:8]};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (data_push && fill_slot_q == slot[0]) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (command_pop && !command_head.invalidate && command_head.slot == slot[0]) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Commands to the compressor
  assign command_push = data_push || walk_push;

  always_comb begin
    command_push_entry.pos.plane = burst_plane_q;
    command_push_entry.pos.row = burst_row_q;
    command_push_entry.invalidate = !data_push;
    command_push_entry.slot = fill_slot_q;
    if (data_push) begin
      command_push_entry.pos.col = burst_start_tile_q + tile_index_q;
    end else begin
      command_push_entry.pos.col = walk_base_q + walk_index_q[COL_W-1:0];
    end
  end

  bdn_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(COMMAND_DEPTH)
  ) u_command_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(command_push),
      .push_data (command_push_entry),
      .push_ready(command_push_ready),
      .pop_valid (command_head_valid),
      .pop_data  (command_head),
      .pop_ready (command_pop),
      .count     (command_count)
  );

  assign xfer_last = command_head.invalidate || (xfer_index_q == 3'(TILE_XFERS - 1));
  assign apt_cmp_valid = command_head_valid;
  assign apt_cmp_xfer.pos = command_head.pos;
  assign apt_cmp_xfer.invalidate = command_head.invalidate;
  assign apt_cmp_xfer.last = xfer_last;
  assign apt_cmp_xfer.samples = command_head.invalidate ? '0 :
      slot_data_q[command_head.slot][xfer_index_q];
  assign cmp_fire = apt_cmp_valid && cmp_apt_ready;
  assign command_pop = cmp_fire && xfer_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_index_q <= '0;
      pushed_count_q <= '0;
      done_count_q <= '0;
      release_count_q <= '0;
      tile_valid_q <= 1'b0;
      tile_pos_q <= '0;
    end else begin
      if (cmp_fire) xfer_index_q <= xfer_last ? '0 : xfer_index_q + 1'b1;
      if (command_push) pushed_count_q <= pushed_count_q + 1'b1;
      if (command_pop) done_count_q <= done_count_q + 1'b1;
      // Two extra cycles so that the bitmap has counted the tile, and a full
      // frame holds AW, before the codec can see the burst's response
      release_count_q <= {release_count_q[0], done_count_q};
      tile_valid_q <= command_pop;
      if (command_pop) tile_pos_q <= command_head.pos;
    end
  end

  assign apt_job_tile_valid = tile_valid_q;
  assign apt_job_tile_pos = tile_pos_q;

  // Responses in AW order
  assign response_push = (state_q == BURST_RESPOND);
  assign response_push_entry = '{
          id: burst_id_q,
          resp: error_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          mark: pushed_count_q
      };

  bdn_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(RESPONSE_DEPTH)
  ) u_response_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(response_push),
      .push_data (response_push_entry),
      .push_ready(response_push_ready),
      .pop_valid (response_head_valid),
      .pop_data  (response_head),
      .pop_ready (s_axi_bvalid && s_axi_bready),
      .count     (response_count)
  );

  assign response_distance = release_count_q[1] - response_head.mark;
  assign s_axi_bvalid = response_head_valid && !response_distance[MARK_W-1];
  assign s_axi_bid = response_head.id;
  assign s_axi_bresp = response_head.resp;

  // Partial-write faults
  assign fault_push = (state_q == BURST_SETUP && fault_push_ready && !burst_legal_q &&
                       burst_accept_q) || strobe_fail;
  assign fault_push_entry = '{
          recovered: 1'b0,
          cause: CAUSE_PARTIAL_WRITE,
          tag: job_desc.target_tag,
          pos: '{plane: burst_plane_q, row: burst_row_q, col: burst_start_tile_q}
      };

  bdn_fifo #(
      .WIDTH($bits(fault_record_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fault_push),
      .push_data (fault_push_entry),
      .push_ready(fault_push_ready),
      .pop_valid (apt_job_fault_valid),
      .pop_data  (apt_job_fault),
      .pop_ready (job_apt_fault_ready),
      .count     (fault_count)
  );

  assign write_idle = (state_q == BURST_IDLE) && (aw_count == '0) && (command_count == '0) &&
      (response_count == '0) && (fault_count == '0) && !tile_valid_q;

endmodule
