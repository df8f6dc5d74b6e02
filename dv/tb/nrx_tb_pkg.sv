// Register map types, file readers and helpers of the lane testbench.
package nrx_tb_pkg;

  // REGISTER MAP
  `include "nrx_reg_entry.svh"
  `include "nrx_regs_map.svh"

  function automatic int find_reg(ref nrx_reg_entry_t map[$], input string name);
    foreach (map[i]) begin
      if (map[i].name == name) return i;
    end
    return -1;
  endfunction

  // Byte lanes of a strobe as a bit mask
  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // WINDOWED FILE READER
  // The waveform of a long run does not fit in memory, so a window of the
  // file is kept and reloaded when an access falls outside it. $ftell and
  // $fseek take 32-bit offsets, so a file past 2 GB comes in parts PATH.0,
  // PATH.1 and so on, all of the length of the first but the last.
  localparam int unsigned WINDOW_BYTES = 1 << 20;

  class nrx_file_window;
    string        path;
    int           fd          [$];
    longint       part_bytes;
    longint       file_bytes;
    longint       start;
    int           valid_bytes;
    logic   [7:0] data        [WINDOW_BYTES];

    function new(string path);
      int handle;
      this.path = path;
      handle = $fopen(path, "rb");
      if (handle != 0) begin
        fd.push_back(handle);
      end else begin
        handle = $fopen($sformatf("%s.0", path), "rb");
        while (handle != 0) begin
          fd.push_back(handle);
          handle = $fopen($sformatf("%s.%0d", path, fd.size()), "rb");
        end
      end
      if (fd.size() == 0) $fatal(1, "cannot open %s", path);
      file_bytes = 0;
      foreach (fd[k]) begin
        void'($fseek(fd[k], 0, 2));
        if (k == 0) part_bytes = longint'($ftell(fd[k]));
        file_bytes += longint'($ftell(fd[k]));
      end
      start = -1;
      valid_bytes = 0;
    endfunction

    // A window from offset, kept within the part that holds byte need
    function void load(longint offset, longint need);
      int     count;
      int     part;
      longint first;
      part  = int'(need / part_bytes);
      first = longint'(part) * part_bytes;
      if (offset < first) offset = first;
      start = offset;
      void'($fseek(fd[part], int'(offset - first), 0));
      count = $fread(data, fd[part]);
      valid_bytes = count;
    endfunction

    function logic [7:0] get_byte(longint offset);
      if (offset < 0 || offset >= file_bytes) begin
        $fatal(1, "%s: byte %0d beyond the file (%0d bytes)", path, offset, file_bytes);
      end
      if (start < 0 || offset < start || offset >= start + valid_bytes) begin
        load(offset - WINDOW_BYTES / 8, offset);
      end
      return data[offset-start];
    endfunction
  endclass

  // Waveform of the channel model: int16 little endian, 64 points a UI
  class nrx_waveform;
    nrx_file_window file;
    real            lsb_per_count;
    longint         points;

    function new(string path, real counts_per_lsb);
      file = new(path);
      lsb_per_count = 1.0 / counts_per_lsb;
      points = file.file_bytes / 2;
    endfunction

    function real point(longint index);
      logic [15:0] raw;
      if (index < 0) index = 0;
      if (index >= points) $fatal(1, "waveform exhausted at point %0d of %0d", index, points);
      raw = {file.get_byte(2 * index + 1), file.get_byte(2 * index)};
      return real'($signed(raw)) * lsb_per_count;
    endfunction

    // Linear interpolation between points
    function real at(real position);
      longint base;
      real    frac;
      base = longint'($floor(position));
      frac = position - real'(base);
      if (frac == 0.0) return point(base);
      return point(base) * (1.0 - frac) + point(base + 1) * frac;
    endfunction
  endclass

  // Transmitted symbols: bits 1:0 line level, bits 3:2 Gray value
  class nrx_symbols;
    nrx_file_window file;

    function new(string path);
      file = new(path);
    endfunction

    function longint count();
      return file.file_bytes;
    endfunction

    function logic [1:0] gray(longint index);
      logic [7:0] raw = file.get_byte(index);
      return raw[3:2];
    endfunction

    function logic [1:0] level(longint index);
      logic [7:0] raw = file.get_byte(index);
      return raw[1:0];
    endfunction
  endclass

  // PAM4 HELPERS
  // Gray value 0..3 to its PCS bit pair, first bit in bit 1
  function automatic logic [1:0] bits_of_gray(logic [1:0] gray);
    case (gray)
      2'd0: return 2'b00;
      2'd1: return 2'b01;
      2'd2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  function automatic int round_half_up(real value);
    return int'($floor(value + 0.5));
  endfunction

  // Stimulus draws that are the same in every simulator
  class nrx_draw;
    logic [63:0] state;

    function new(longint seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
      if (state == 0) state = 1;
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    // Uniform in [-span, span]
    function real uniform(real span);
      return span * (2.0 * real'(next()) / 4294967295.0 - 1.0);
    endfunction
  endclass

endpackage
