// Output surfaces: memory coordinates, plane layout, chroma downsampling and stochastic rounding

class afl_out_layout;

  static function bit is_yuv(afl_job job);
    return afl_yuv_format::is_yuv(job.out_format);
  endfunction

  static function int unsigned plane_count(afl_job job);
    return is_yuv(job) ? afl_yuv_format::plane_count(job.out_format) : 1;
  endfunction

  static function bit across(afl_job job);
    return is_yuv(job) && afl_yuv_format::subsampling(job.out_format) != YUV_444;
  endfunction

  static function bit down(afl_job job);
    return is_yuv(job) && afl_yuv_format::subsampling(job.out_format) == YUV_420;
  endfunction

  // Image size in memory, after transpose
  static function void memory_size(afl_job job, output int unsigned width,
                                   output int unsigned height);
    width  = job.out_transpose ? job.out_height : job.out_width;
    height = job.out_transpose ? job.out_width : job.out_height;
  endfunction

  // Transpose first, then the flips along the memory axes
  static function void to_memory(afl_job job, int unsigned x, int unsigned y,
                                 output int unsigned column, output int unsigned row);
    int unsigned width;
    int unsigned height;
    memory_size(job, width, height);
    column = job.out_transpose ? y : x;
    row = job.out_transpose ? x : y;
    if (job.out_flip_x) column = width - 1 - column;
    if (job.out_flip_y) row = height - 1 - row;
  endfunction

  // A composition rectangle in memory coordinates
  static function void rect_to_memory(
      afl_job job, int unsigned left, int unsigned top, int unsigned right, int unsigned bottom,
      output int unsigned memory_left, output int unsigned memory_top,
      output int unsigned memory_right, output int unsigned memory_bottom);
    int unsigned width;
    int unsigned height;
    memory_size(job, width, height);
    memory_left = job.out_transpose ? top : left;
    memory_right = job.out_transpose ? bottom : right;
    memory_top = job.out_transpose ? left : top;
    memory_bottom = job.out_transpose ? right : bottom;
    if (job.out_flip_x) begin
      int unsigned first = width - memory_right;
      memory_right = width - memory_left;
      memory_left  = first;
    end
    if (job.out_flip_y) begin
      int unsigned first = height - memory_bottom;
      memory_bottom = height - memory_top;
      memory_top = first;
    end
  endfunction

  static function void memory_box(afl_job job, output int unsigned left, output int unsigned top,
                                  output int unsigned right, output int unsigned bottom);
    int unsigned box_left;
    int unsigned box_top;
    int unsigned box_right;
    int unsigned box_bottom;
    job.written_box(box_left, box_top, box_right, box_bottom);
    rect_to_memory(job, box_left, box_top, box_right, box_bottom, left, top, right, bottom);
  endfunction

  // Bytes of a sample, a chroma pair or an RGB pixel in plane p
  static function int unsigned sample_size(afl_job job, int unsigned plane);
    int unsigned bytes;
    if (!is_yuv(job)) return format_bytes(job.out_format);
    bytes = afl_yuv_format::sample_bytes(job.out_format);
    return (plane != 0 && !afl_yuv_format::planar(job.out_format)) ? 2 * bytes : bytes;
  endfunction

  // Samples per row and rows of plane p in memory
  static function int unsigned plane_width(afl_job job, int unsigned plane);
    int unsigned width;
    int unsigned height;
    memory_size(job, width, height);
    return (plane == 0 || !across(job)) ? width : (width + 1) / 2;
  endfunction

  static function int unsigned plane_height(afl_job job, int unsigned plane);
    int unsigned width;
    int unsigned height;
    memory_size(job, width, height);
    return (plane == 0 || !down(job)) ? height : (height + 1) / 2;
  endfunction

  static function afl_addr_t plane_addr(afl_job job, int unsigned plane);
    return plane == 0 ? job.out_addr : job.out_chroma_addr[plane-1];
  endfunction

  static function bit [31:0] plane_pitch(afl_job job, int unsigned plane);
    return plane == 0 ? job.out_pitch : job.out_chroma_pitch[plane-1];
  endfunction

  static function afl_addr_t sample_address(afl_job job, int unsigned plane, int unsigned column,
                                            int unsigned row);
    return afl_addr_t'(plane_addr(job, plane) + longint'(row) * plane_pitch(job, plane) +
                       longint'(column) * sample_size(job, plane));
  endfunction

  // Padded sizes of a YUV output's planes; an RGB plane is as large as the image
  static function int unsigned padded_width(afl_job job, int unsigned plane);
    if (!is_yuv(job)) return plane_width(job, plane);
    return plane == 0 ? job.out_luma_wpad : job.out_chroma_wpad;
  endfunction

  static function int unsigned padded_height(afl_job job, int unsigned plane);
    if (!is_yuv(job)) return plane_height(job, plane);
    return plane == 0 ? job.out_luma_hpad : job.out_chroma_hpad;
  endfunction

  static function void fit_pads(afl_job job);
    if (!is_yuv(job) || job.out_luma_wpad != 0) return;
    job.out_luma_wpad = plane_width(job, 0);
    job.out_luma_hpad = plane_height(job, 0);
    job.out_chroma_wpad = plane_width(job, 1);
    job.out_chroma_hpad = plane_height(job, 1);
  endfunction

  // Smallest pitch that holds a padded row of plane p
  static function int unsigned tight_pitch(afl_job job, int unsigned plane);
    return (padded_width(job, plane) * sample_size(job, plane) + 31) / 32 * 32;
  endfunction

  // Plane 0 takes the one random draw that RGB jobs have always made
  static function void place(afl_job job, afl_heap heap);
    fit_pads(job);
    for (int unsigned p = 0; p < plane_count(job); p++) begin
      bit [31:0] pitch = 32'(tight_pitch(job, p) + 32 * $urandom_range(2, 0));
      afl_addr_t address = heap.alloc(longint'(pitch) * padded_height(job, p));
      if (p == 0) begin
        job.out_pitch = pitch;
        job.out_addr  = address;
      end else begin
        job.out_chroma_pitch[p-1] = pitch;
        job.out_chroma_addr[p-1]  = address;
      end
    end
  endfunction

  // Plane contents before the job, every row up to its pitch
  static function void load(afl_job job, afl_image image);
    for (int unsigned p = 0; p < plane_count(job); p++)
    image.fill_random(plane_addr(job, p), longint'(plane_pitch(job, p)) * padded_height(job, p));
  endfunction

  // Chroma columns and rows that hold a sample of the luma box
  static function void chroma_box(
      afl_job job, int unsigned left, int unsigned top, int unsigned right, int unsigned bottom,
      output int unsigned chroma_left, output int unsigned chroma_top,
      output int unsigned chroma_right, output int unsigned chroma_bottom);
    int unsigned shift_x = across(job);
    int unsigned shift_y = down(job);
    chroma_left = left >> shift_x;
    chroma_right = ((right - 1) >> shift_x) + 1;
    chroma_top = top >> shift_y;
    chroma_bottom = ((bottom - 1) >> shift_y) + 1;
  endfunction

  // Exactly the bytes of the written box may be written, on every plane
  static function void add_guards(afl_job job, afl_axi_mem mem);
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    memory_box(job, left, top, right, bottom);
    if (right <= left || bottom <= top) return;
    for (int unsigned p = 0; p < plane_count(job); p++) begin
      int unsigned plane_left = left;
      int unsigned plane_top = top;
      int unsigned plane_right = right;
      int unsigned plane_bottom = bottom;
      if (p != 0)
        chroma_box(job, left, top, right, bottom, plane_left, plane_top, plane_right, plane_bottom);
      for (int unsigned row = plane_top; row < plane_bottom; row++)
      mem.add_guard($sformatf("%s output plane %0d row %0d", job.name, p, row), sample_address(
                    job, p, plane_left, row), (plane_right - plane_left) * sample_size(job, p),
                    AFL_ACCESS_WRITE);
    end
  endfunction

  // ------------------------------------------------------------------
  // Stochastic rounding

  static function bit [15:0] noise(bit [15:0] seed, int unsigned column, int unsigned row,
                                   int unsigned component);
    bit [31:0] v = {column[13:0], row[13:0], component[1:0], 2'b00} ^ {seed, seed};
    repeat (3) begin
      v ^= v << 13;
      v ^= v >> 17;
      v ^= v << 5;
      v = v + 32'h9E37_79B9;
    end
    return v[31:16];
  endfunction

  // floor(q + r / 65536) for q = h (2^n - 1), h clamped to [0, 1]
  static function int unsigned stochastic_half(bit [15:0] h, int unsigned bits, bit [15:0] r);
    longint unsigned top = (64'd1 << bits) - 1;
    bit sign;
    longint unsigned significand;
    int exponent;
    int shift;
    if (afl_fp16::is_nan(h) || h[15]) return 0;
    if (afl_fp16::is_inf(h) || h >= 16'h3C00) return int'(top);
    afl_fp16::decode(h, sign, significand, exponent);
    shift = -exponent;
    return int'(((significand * top << 16) + (longint'(r) << shift)) >> (shift + 16));
  endfunction

  // floor(q + r / 65536) for q = c (2^n - 1) / 65535, c clamped to [0, 65535]
  static function int unsigned stochastic_code(longint value, int unsigned bits, bit [15:0] r);
    longint unsigned top = (64'd1 << bits) - 1;
    if (value < 0) value = 0;
    if (value > 65535) value = 65535;
    return int'(((longint'(value) * top << 16) + longint'(r) * 65535) / (64'd65535 << 16));
  endfunction

  // ------------------------------------------------------------------
  // YUV planes

  // Luma samples of a chroma sample along one axis: the siting picks the even
  // or odd one or both; a partner outside the box is replaced by the one inside
  static function void members(bit subsampled, bit [1:0] siting, int unsigned index,
                               int unsigned low, int unsigned high, ref int unsigned picked[$]);
    int unsigned even = 2 * index;
    int unsigned odd = 2 * index + 1;
    bit has_even = even >= low && even < high;
    bit has_odd = odd >= low && odd < high;
    picked.delete();
    if (!subsampled) picked.push_back(index);
    else if (!has_odd) picked.push_back(even);
    else if (!has_even) picked.push_back(odd);
    else if (siting == 2'd0) picked.push_back(even);
    else if (siting == 2'd2) picked.push_back(odd);
    else begin
      picked.push_back(even);
      picked.push_back(odd);
    end
  endfunction

  static function void put_word(afl_job job, afl_addr_t address, int unsigned code,
                                ref afl_byte_map_t written);
    bit [15:0] word = afl_yuv_format::word(job.out_format, code, 16'h0000);
    written[address] = word[7:0];
    if (afl_yuv_format::sample_bytes(job.out_format) == 2)
      written[afl_addr_t'(address+1)] = word[15:8];
  endfunction

  // Luma as it is, chroma downsampled on the quantized codes with rounding half up
  static function void write_yuv(afl_job job, ref afl_yuv_codes_t grid[int],
                                 ref afl_byte_map_t written);
    int unsigned left;
    int unsigned top;
    int unsigned right;
    int unsigned bottom;
    int unsigned chroma_left;
    int unsigned chroma_top;
    int unsigned chroma_right;
    int unsigned chroma_bottom;
    int unsigned columns[$];
    int unsigned rows[$];
    int unsigned sum[3];
    int unsigned count;
    int unsigned chroma[3];
    int unsigned pair_bytes = afl_yuv_format::sample_bytes(job.out_format);
    bit planar = afl_yuv_format::planar(job.out_format);
    int key;

    if (grid.first(key)) begin
      do begin
          put_word(job, sample_address(job, 0, key % 65536, key / 65536), grid[key][1], written);
          end while (grid.next(key));
    end

    memory_box(job, left, top, right, bottom);
    if (right <= left || bottom <= top) return;
    chroma_box(job, left, top, right, bottom, chroma_left, chroma_top, chroma_right, chroma_bottom);
    for (int unsigned ky = chroma_top; ky < chroma_bottom; ky++)
    for (int unsigned kx = chroma_left; kx < chroma_right; kx++) begin
      members(across(job), job.out_siting_x, kx, left, right, columns);
      members(down(job), job.out_siting_y, ky, top, bottom, rows);
      sum   = '{0, 0, 0};
      count = 0;
      foreach (rows[j])
      foreach (columns[i]) begin
        key = int'(rows[j] * 65536 + columns[i]);
        if (!grid.exists(key)) begin
          afl_log::error("model", $sformatf(
                         "%s: chroma (%0d, %0d) needs luma (%0d, %0d), which is not written",
                         job.name,
                         kx,
                         ky,
                         columns[i],
                         rows[j]
                         ));
          continue;
        end
        for (int c = 0; c < 3; c++) sum[c] += grid[key][c];
        count++;
      end
      if (count == 0) continue;
      for (int c = 0; c < 3; c++) chroma[c] = (sum[c] + count / 2) / count;

      // U then V
      if (planar) begin
        put_word(job, sample_address(job, 1, kx, ky), chroma[2], written);
        put_word(job, sample_address(job, 2, kx, ky), chroma[0], written);
      end else begin
        put_word(job, sample_address(job, 1, kx, ky), chroma[2], written);
        put_word(job, afl_addr_t'(sample_address(job, 1, kx, ky) + pair_bytes), chroma[0], written);
      end
    end
  endfunction

endclass
