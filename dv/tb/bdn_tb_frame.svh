// Sample image of one frame and its bus beats

class bdn_tb_frame;
  int width;
  int height;
  bit depth10;
  int luma[];
  int chroma[];
  bit tile_known[];
  bit tile_slverr[];
  int missing_tiles;

  function new(int width_tiles, int height_rows, bit depth10);
    width = 32 * width_tiles;
    height = 4 * height_rows;
    this.depth10 = depth10;
    luma = new[width * height];
    chroma = new[width * height / 2];
    tile_known = new[2 * 512 * 64];
    tile_slverr = new[2 * 512 * 64];
  endfunction

  function int width_tiles();
    return width / 32;
  endfunction

  function int rows(int plane);
    return plane == 0 ? height / 4 : height / 8;
  endfunction

  function int beats_per_tile();
    return depth10 ? 16 : 8;
  endfunction

  function int tile_key(int plane, int row, int col);
    return (plane * 512 + row) * 64 + col;
  endfunction

  function int sample (int plane, int y, int x);
    return plane == 0 ? luma[y*width+x] : chroma[y*width+x];
  endfunction

  function void set_sample(int plane, int y, int x, int value);
    if (plane == 0) luma[y*width+x] = value;
    else chroma[y*width+x] = value;
  endfunction

  // One sample per line, 3 hex digits, raster order
  function bit load_plane(int plane, string path);
    int fd;
    int value;
    int total;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("[tb] ERROR cannot open %s", path);
      return 1'b0;
    end
    total = plane == 0 ? width * height : width * height / 2;
    for (int i = 0; i < total; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        $display("[tb] ERROR %s ends after %0d of %0d samples", path, i, total);
        $fclose(fd);
        return 1'b0;
      end
      if (plane == 0) luma[i] = value;
      else chroma[i] = value;
    end
    $fclose(fd);
    for (int row = 0; row < rows(plane); row++)
    for (int col = 0; col < width_tiles(); col++) tile_known[tile_key(plane, row, col)] = 1'b1;
    return 1'b1;
  endfunction

  // Expected reads: "R <plane> <row> <col>" followed by 128 samples, or "S"
  // for a tile that reads back with SLVERR on every beat
  function bit load_reads(string path);
    int    fd;
    int    plane;
    int    row;
    int    col;
    int    value;
    int    tiles;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("[tb] ERROR cannot open %s", path);
      return 1'b0;
    end
    tiles = 0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if ((tag != "R" && tag != "S") || $fscanf(fd, "%d %d %d", plane, row, col) != 3) begin
        $display("[tb] ERROR %s: bad record after %0d tiles", path, tiles);
        $fclose(fd);
        return 1'b0;
      end
      if (plane > 1 || row >= rows(plane) || col >= width_tiles()) begin
        $display("[tb] ERROR %s: tile %0d/%0d/%0d outside the frame", path, plane, row, col);
        $fclose(fd);
        return 1'b0;
      end
      for (int i = 0; i < 128; i++) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          $display("[tb] ERROR %s: short tile %0d/%0d/%0d", path, plane, row, col);
          $fclose(fd);
          return 1'b0;
        end
        set_sample(plane, 4 * row + i / 32, 32 * col + i % 32, value);
      end
      tile_known[tile_key(plane, row, col)]  = 1'b1;
      tile_slverr[tile_key(plane, row, col)] = tag == "S";
      tiles++;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function bit known(int plane, int row, int col);
    return tile_known[tile_key(plane, row, col)];
  endfunction

  // Bus beat of a tile: 16 bytes at 8 bits, 8 little-endian containers in P010
  function bit [127:0] beat(int plane, int row, int col, int index);
    bit [127:0] data;
    int         y;
    int         x;
    data = '0;
    if (depth10) begin
      y = 4 * row + index / 4;
      x = 32 * col + 8 * (index % 4);
      for (int j = 0; j < 8; j++) data[16*j+:16] = 16'(sample (plane, y, x + j) << 6);
    end else begin
      y = 4 * row + index / 2;
      x = 32 * col + 16 * (index % 2);
      for (int j = 0; j < 16; j++) data[8*j+:8] = 8'(sample (plane, y, x + j));
    end
    return data;
  endfunction

  function int tile_samples();
    return width * height * 3 / 2;
  endfunction
endclass
