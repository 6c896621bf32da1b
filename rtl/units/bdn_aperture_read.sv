// Read half of the codec aperture. A legal AR is split into tile requests for
// the fetch engine from the cycle after its handshake, and R beats are
// returned in AR order, each tile's beats taken from the decompressor that
// the fetch engine routed it to. Illegal reads return zero beats with SLVERR.

module bdn_aperture_read
  import bdn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic       [   CODEC_ID_W-1:0] s_axi_arid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits above the aperture are ignored
    input  logic       [   APT_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [              7:0] s_axi_arlen,
    input  logic       [              2:0] s_axi_arsize,
    input  logic       [              1:0] s_axi_arburst,
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    output logic       [   CODEC_ID_W-1:0] s_axi_rid,
    output logic       [   AXI_DATA_W-1:0] s_axi_rdata,
    output logic       [              1:0] s_axi_rresp,
    output logic                           s_axi_rlast,
    output logic                           s_axi_rvalid,
    input  logic                           s_axi_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame fields are used here
    input  job_desc_t                      job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           burst_accept,
    input  logic                           burst_hold,
    output logic                           apt_fch_valid,
    output tile_pos_t                      apt_fch_pos,
    input  logic                           fch_apt_ready,
    input  logic                           fch_apt_route_valid,
    input  logic                           fch_apt_route_dcp,
    input  logic       [DECOMPRESSORS-1:0] dcp_apt_valid,
    input  read_beat_t [DECOMPRESSORS-1:0] dcp_apt_beat,
    output logic       [DECOMPRESSORS-1:0] apt_dcp_ready,
    output logic                           apt_job_illegal_read,
    output logic                           read_idle
);

  localparam int unsigned BURST_DEPTH = 16;
  localparam int unsigned SPLIT_DEPTH = 8;
  localparam int unsigned OUTSTANDING_W = $clog2(READS_OUTSTANDING + 1);

  typedef struct packed {
    logic [CODEC_ID_W-1:0] id;
    logic legal;
    logic depth10;
    logic [7:0] len;
  } burst_t;

  typedef struct packed {
    tile_pos_t  pos;
    logic [4:0] last_tile;
  } split_t;

  typedef struct packed {
    logic [CODEC_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  logic awake_q;

  // AR decode
  logic ar_surface;
  logic ar_plane;
  logic [ROW_W-1:0] ar_row;
  logic [APT_ROW_LSB-1:0] ar_offset;
  logic [6:0] ar_start_tile;
  logic ar_tile_aligned;
  logic ar_len_ok;
  logic [5:0] ar_tiles;
  logic [ROW_W:0] ar_plane_rows;
  logic [7:0] ar_end_tile;
  logic ar_legal;
  logic ar_fire;
  burst_t burst_push_entry;
  split_t split_push_entry;
  logic burst_push_ready;
  logic split_push_ready;
  logic illegal_q;

  // Split into tile requests
  split_t split_head;
  logic split_head_valid;
  logic split_pop;
  logic [4:0] split_index_q;
  logic fch_fire;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  // Routes
  logic route_head_valid;
  logic route_head;
  logic route_pop;

  // Return
  burst_t burst_head;
  logic burst_head_valid;
  logic burst_pop;
  logic [7:0] beat_q;
  logic [3:0] tile_beat_q;
  logic [3:0] tile_last_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Tile ends are counted here, the checker compares them with last
  read_beat_t source_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic source_valid;
  r_beat_t source_r;
  logic skid_ready;
  logic return_fire;
  logic tile_done;
  r_beat_t r_out;

  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic [$clog2(SPLIT_DEPTH+1)-1:0] split_count;
  logic [$clog2(READS_OUTSTANDING+1)-1:0] route_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Never low, because routes never outnumber the outstanding tiles
  logic route_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // No AR is taken while reset is asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  // AR decode
  assign ar_surface = s_axi_araddr[APT_SURFACE_BIT];
  assign ar_plane = s_axi_araddr[APT_PLANE_BIT];
  assign ar_row = s_axi_araddr[APT_PLANE_BIT-1:APT_ROW_LSB];
  assign ar_offset = s_axi_araddr[APT_ROW_LSB-1:0];
  assign ar_start_tile = job_desc.depth10 ? {1'b0, ar_offset[13:8]} : ar_offset[13:7];
  assign ar_tile_aligned = job_desc.depth10 ? (ar_offset[7:0] == '0) : (ar_offset[6:0] == '0);
  assign ar_len_ok = job_desc.depth10 ? (s_axi_arlen[3:0] == 4'hf) : (s_axi_arlen[2:0] == 3'h7);
  assign ar_tiles = job_desc.depth10 ? 6'(s_axi_arlen[7:4]) + 1'b1 : 6'(s_axi_arlen[7:3]) + 1'b1;
  assign ar_plane_rows = ar_plane ? {1'b0, job_desc.height_rows[ROW_W:1]} : job_desc.height_rows;
  assign ar_end_tile = {1'b0, ar_start_tile} + 8'(ar_tiles);
  assign ar_legal = burst_accept && ar_surface && ({1'b0, ar_row} < ar_plane_rows) &&
      (s_axi_arburst == AXI_BURST_INCR) && (s_axi_arsize == AXI_SIZE_16) &&
      ar_tile_aligned && ar_len_ok && (ar_end_tile <= {1'b0, job_desc.width_tiles});

  assign s_axi_arready = awake_q && burst_push_ready && split_push_ready && !burst_hold;
  assign ar_fire = s_axi_arvalid && s_axi_arready;

  assign burst_push_entry = '{
          id: s_axi_arid,
          legal: ar_legal,
          depth10: job_desc.depth10,
          len: s_axi_arlen
      };
  assign split_push_entry = '{
          pos: '{plane: ar_plane, row: ar_row, col: ar_start_tile[COL_W-1:0]},
          last_tile: 5'(ar_tiles - 1'b1)
      };

  bdn_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_fire),
      .push_data (burst_push_entry),
      .push_ready(burst_push_ready),
      .pop_valid (burst_head_valid),
      .pop_data  (burst_head),
      .pop_ready (burst_pop),
      .count     (burst_count)
  );

  bdn_fifo #(
      .WIDTH($bits(split_t)),
      .DEPTH(SPLIT_DEPTH)
  ) u_split_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_fire && ar_legal),
      .push_data (split_push_entry),
      .push_ready(split_push_ready),
      .pop_valid (split_head_valid),
      .pop_data  (split_head),
      .pop_ready (split_pop),
      .count     (split_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) illegal_q <= 1'b0;
    else illegal_q <= ar_fire && !ar_legal;
  end

  assign apt_job_illegal_read = illegal_q;

  // Tile requests
  assign apt_fch_valid = split_head_valid && (outstanding_q != OUTSTANDING_W'(READS_OUTSTANDING));
  assign apt_fch_pos = '{
          plane: split_head.pos.plane,
          row: split_head.pos.row,
          col: split_head.pos.col + COL_W'(split_index_q)
      };
  assign fch_fire = apt_fch_valid && fch_apt_ready;
  assign split_pop = fch_fire && (split_index_q == split_head.last_tile);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_index_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (fch_fire) split_index_q <= split_pop ? '0 : split_index_q + 1'b1;
      if (fch_fire != tile_done) begin
        outstanding_q <= fch_fire ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
    end
  end

  // Routes, bounded by the outstanding tiles so no ready is needed
  bdn_fifo #(
      .WIDTH(1),
      .DEPTH(READS_OUTSTANDING)
  ) u_route_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fch_apt_route_valid),
      .push_data (fch_apt_route_dcp),
      .push_ready(route_push_ready),
      .pop_valid (route_head_valid),
      .pop_data  (route_head),
      .pop_ready (route_pop),
      .count     (route_count)
  );

  // Beat source
  assign tile_last_beat = burst_head.depth10 ? 4'd15 : 4'd7;
  assign source_beat = dcp_apt_beat[route_head];

  always_comb begin
    source_valid = 1'b0;
    source_r = '{
        id: burst_head.id,
        data: '0,
        resp: AXI_RESP_SLVERR,
        last: beat_q == burst_head.len
    };
    if (burst_head_valid) begin
      if (!burst_head.legal) begin
        source_valid = 1'b1;
      end else begin
        source_valid  = route_head_valid && dcp_apt_valid[route_head];
        source_r.resp = source_beat.slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        for (int i = 0; i < BEAT_SAMPLES; i++) begin
          if (burst_head.depth10) begin
            if (i < BEAT_SAMPLES / 2) source_r.data[16*i+:16] = {source_beat.samples[i], 6'b000000};
          end else begin
            source_r.data[8*i+:8] = source_beat.samples[i][7:0];
          end
        end
      end
    end
  end

  always_comb begin
    apt_dcp_ready = '0;
    if (burst_head_valid && burst_head.legal && route_head_valid && skid_ready) begin
      apt_dcp_ready[route_head] = 1'b1;
    end
  end

  assign return_fire = source_valid && skid_ready;
  assign burst_pop   = return_fire && (beat_q == burst_head.len);
  assign tile_done   = return_fire && burst_head.legal && (tile_beat_q == tile_last_beat);
  assign route_pop   = tile_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      tile_beat_q <= '0;
    end else if (return_fire) begin
      beat_q <= burst_pop ? '0 : beat_q + 1'b1;
      tile_beat_q <= (burst_pop || tile_done) ? '0 : tile_beat_q + 1'b1;
    end
  end

  // One register stage to the R channel
  bdn_skid #(
      .WIDTH($bits(r_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (source_valid),
      .in_data  (source_r),
      .in_ready (skid_ready),
      .out_valid(s_axi_rvalid),
      .out_data (r_out),
      .out_ready(s_axi_rready)
  );

  assign s_axi_rid = r_out.id;
  assign s_axi_rdata = r_out.data;
  assign s_axi_rresp = r_out.resp;
  assign s_axi_rlast = r_out.last;

  assign read_idle = (burst_count == '0) && (split_count == '0) && (route_count == '0) &&
      (outstanding_q == '0) && !s_axi_rvalid && skid_ready && !illegal_q;

endmodule
