package tb_ppu_ref_pkg;

  // ==========================================================================
  // TEST RECORDS
  // ==========================================================================
  typedef struct {
    bit             enable;
    bit [7:0]       node_mask;
    bit [1:0]       drain_dest;
    bit [31:0]      psum_route;
    bit [12:0]      out_base;
    bit             out_streaming;
    bit [7:0]       zero_point;
    bit [7:0]       clamp_min;
    bit [7:0]       clamp_max;
    bit [3:0][7:0]  count_m1;
    bit [3:0][15:0] out_stride;
    bit [5:0]       chan_base;
    bit [3:0][5:0]  chan_step;
    bit [11:0]      param_base;
    bit             param_streaming;
    bit [6:0]       param_channels;
    bit [1:0]       mac_mode;
    bit             pool_enable;
    bit             pool_average;
    bit             pool_window3;
    bit [1:0]       pool_stride_m1;
    bit             pool_count_pad;
    bit [1:0]       pad_top;
    bit [1:0]       pad_left;
    bit [7:0]       in_width_m1;
    bit [7:0]       in_height_m1;
    bit [7:0]       out_width_m1;
    bit [7:0]       out_height_m1;
    bit [2:0]       groups_m1;
    bit             pool_sparse;
    bit             pool_across;
    bit [1:0]       skip_first;
    bit [1:0]       extra_last;
    bit [7:0]       row_tiles_m1;
    bit [7:0]       level0_m1;
    bit [7:0]       cut_columns;
    bit [7:0]       cut_rows;
  } tile_cfg_t;

  typedef struct {
    bit [31:0] bias;
    bit [15:0] multiplier;
    bit [5:0]  shift;
    bit [31:0] scale;  // FP8 layers
  } channel_t;

  typedef struct {
    bit [11:0]  row;
    bit [3:0]   lanes;
    bit [127:0] data;
  } write_t;

  typedef bit [7:0][31:0] psum_word_t;

  // ==========================================================================
  // REFERENCE
  // ==========================================================================
  function automatic bit [7:0] requantize(input bit [31:0] psum, input channel_t ch, input bit [7:0] zero_point,
                                          input bit [7:0] clamp_min, input bit [7:0] clamp_max);
    logic signed [127:0] s;
    logic signed [127:0] p;
    logic signed [127:0] low;
    logic signed [127:0] remainder;
    logic signed [127:0] half;
    logic signed [127:0] q;
    logic signed [127:0] y;
    bit [31:0] sum;
    sum = psum + ch.bias;
    s   = 128'($signed(sum));
    p   = s * $signed({112'd0, ch.multiplier});
    if (ch.shift == 0) begin
      q = p;
    end else begin
      low = p >>> ch.shift;
      remainder = p - (low <<< ch.shift);
      half = 128'sd1 <<< (ch.shift - 1);
      if (remainder > half) q = low + 1;
      else if (remainder == half) q = low + 128'(low[0]);
      else q = low;
    end
    y = q + 128'($signed(zero_point));
    if (y < 128'($signed(clamp_min))) y = 128'($signed(clamp_min));
    if (y > 128'($signed(clamp_max))) y = 128'($signed(clamp_max));
    return y[7:0];
  endfunction

  // ==========================================================================
  // FP8 REFERENCE
  // ==========================================================================
  // Binary32 results are formed in double precision and rounded once more.
  // Because 53 >= 2 * 24 + 2, that double rounding of a sum or product is
  // exact, so the model shares no structure with the hardware.
  // Tests on the bit pattern, because a simulator may fold x != x to false.
  function automatic bit real_is_nan(input real x);
    bit [63:0] b;
    b = $realtobits(x);
    return b[62:52] == 11'h7FF && b[51:0] != 0;
  endfunction

  function automatic bit real_is_inf(input real x);
    bit [63:0] b;
    b = $realtobits(x);
    return b[62:52] == 11'h7FF && b[51:0] == 0;
  endfunction

  function automatic real signed_zero(input bit negative);
    return $bitstoreal({negative, 63'd0});
  endfunction

  function automatic real power_of_two(input int e);
    return $bitstoreal({1'b0, 11'(e + 1023), 52'd0});
  endfunction

  // round to a format with frac_bits fraction bits and smallest normal exponent min_exp, unbounded above
  function automatic real round_format(input real x, input int frac_bits, input int min_exp);
    bit [63:0] b;
    int e;
    real ulp;
    real q;
    real below;
    real r;
    if (real_is_nan(x) || real_is_inf(x) || x == 0.0) return x;
    b = $realtobits(x);
    e = int'(b[62:52]) - 1023;
    if (e < min_exp) e = min_exp;
    ulp = power_of_two(e - frac_bits);
    q = (x < 0.0 ? -x : x) / ulp;
    below = $floor(q);
    if (q - below > 0.5) r = below + 1.0;
    else if (q - below < 0.5) r = below;
    else r = ($rtoi($floor(below / 2.0) * 2.0) == $rtoi(below)) ? below : below + 1.0;
    r = r * ulp;
    if (r == 0.0) return signed_zero(x < 0.0);
    return x < 0.0 ? -r : r;
  endfunction

  function automatic real fl32(input real x);
    real r;
    r = round_format(x, 23, -126);
    if (real_is_nan(r)) return r;
    if (r >= power_of_two(128)) return $bitstoreal(64'h7FF0_0000_0000_0000);
    if (r <= -power_of_two(128)) return $bitstoreal(64'hFFF0_0000_0000_0000);
    return r;
  endfunction

  // binary32 bits to a real; subnormals only where allowed
  function automatic real f32_value(input bit [31:0] v, input bit flush);
    if (v[30:23] == 8'hFF) return $bitstoreal({v[31], 11'h7FF, v[22:0] != 0 ? 52'h8_0000_0000_0000 : 52'd0});
    if (v[30:23] == 0) begin
      if (flush || v[22:0] == 0) return signed_zero(v[31]);
      return (v[31] ? -1.0 : 1.0) * real'(v[22:0]) * power_of_two(-149);
    end
    return $bitstoreal({v[31], 11'(int'(v[30:23]) - 127 + 1023), v[22:0], 29'd0});
  endfunction

  function automatic real fp8_real(input bit [7:0] v, input bit e5m2);
    int frac_bits;
    int bias;
    int field;
    int fraction;
    real magnitude;
    frac_bits = e5m2 ? 2 : 3;
    bias = e5m2 ? 15 : 7;
    field = int'(v[6:0]) >> frac_bits;
    fraction = int'(v[6:0]) & ((1 << frac_bits) - 1);
    if (!e5m2 && v[6:0] == 7'h7F) return $bitstoreal(64'h7FF8_0000_0000_0000);
    if (e5m2 && field == 31) return fraction != 0 ? $bitstoreal(64'h7FF8_0000_0000_0000) :
        $bitstoreal({v[7], 63'h7FF0_0000_0000_0000});
    if (field == 0) magnitude = real'(fraction) * power_of_two(1 - bias - frac_bits);
    else magnitude = real'((1 << frac_bits) + fraction) * power_of_two(field - bias - frac_bits);
    return v[7] ? -magnitude : (magnitude == 0.0 ? signed_zero(1'b0) : magnitude);
  endfunction

  function automatic bit [7:0] fp8_code(input real u, input bit e5m2);
    int frac_bits;
    int bias;
    int min_exp;
    real largest;
    real r;
    real a;
    bit [63:0] b;
    int e;
    int m;
    bit negative;
    frac_bits = e5m2 ? 2 : 3;
    bias = e5m2 ? 15 : 7;
    min_exp = 1 - bias;
    largest = e5m2 ? 57344.0 : 448.0;
    if (real_is_nan(u)) return 8'h7F;
    negative = $realtobits(u) >> 63;
    r = round_format(u, frac_bits, min_exp);
    a = r < 0.0 ? -r : r;
    if (a > largest) return {negative, e5m2 ? 7'h7B : 7'h7E};
    if (a == 0.0) return {negative, 7'd0};
    b = $realtobits(a);
    e = int'(b[62:52]) - 1023;
    if (e < min_exp) return {negative, 7'($rtoi(a / power_of_two(min_exp - frac_bits)))};
    m = $rtoi(a / power_of_two(e - frac_bits)) - (1 << frac_bits);
    return {negative, 7'(((e + bias) << frac_bits) + m)};
  endfunction

  function automatic bit [7:0] float_output(input bit [31:0] psum, input channel_t ch, input bit [7:0] clamp_min,
                                            input bit [7:0] clamp_max, input bit e5m2);
    real t;
    real u;
    real low;
    real high;
    t = fl32(f32_value(psum, 1'b0) + f32_value(ch.bias, 1'b1));
    u = fl32(t * f32_value(ch.scale, 1'b1));
    low = fp8_real(clamp_min, e5m2);
    high = fp8_real(clamp_max, e5m2);
    if (u < low) u = low;
    if (u > high) u = high;
    return fp8_code(u, e5m2);
  endfunction

  function automatic bit tile_is_active(input tile_cfg_t c, input bit last, input int node);
    bit source;
    source = 1'b0;
    for (int d = 0; d < 8; d++) begin
      if (c.psum_route[4*d+3] && c.psum_route[4*d+:3] == 3'(node)) source = 1'b1;
    end
    return c.enable && c.node_mask[node] && c.drain_dest == 2'd0 && !source && last;
  endfunction

  // steps of the output nest, level 0 outermost
  function automatic void walk_nest(input tile_cfg_t c, input bit half, ref bit [12:0] step_addr[$],
                                    ref bit [5:0] step_chan[$]);
    step_addr.delete();
    step_chan.delete();
    for (int j0 = 0; j0 <= int'(c.count_m1[0]); j0++) begin
      for (int j1 = 0; j1 <= int'(c.count_m1[1]); j1++) begin
        for (int j2 = 0; j2 <= int'(c.count_m1[2]); j2++) begin
          for (int j3 = 0; j3 <= int'(c.count_m1[3]); j3++) begin
            int a;
            int ch;
            int j  [4];
            j  = '{j0, j1, j2, j3};
            a  = int'(c.out_base);
            ch = int'(c.chan_base);
            for (int l = 0; l < 4; l++) begin
              a  = a + j[l] * int'($signed(c.out_stride[l]));
              ch = ch + j[l] * int'($signed(c.chan_step[l]));
            end
            a = a & 32'h1FFF;
            if (half && c.out_streaming) a = a ^ 32'h1000;
            step_addr.push_back(13'(a));
            step_chan.push_back(6'(ch));
          end
        end
      end
    end
  endfunction

  // channels beyond the loaded count hold zero parameters
  function automatic channel_t channel_of(input tile_cfg_t c, input channel_t channels[64], input int ch);
    channel_t zero;
    zero = '{default: '0};
    return (ch < int'(c.param_channels)) ? channels[ch] : zero;
  endfunction

  // expected writes of one tile, greedy pairing of consecutive halves of one row
  function automatic void expect_outputs(input tile_cfg_t c, input channel_t channels[64],
                                         input bit [12:0] step_addr[$], input bit [5:0] step_chan[$],
                                         input psum_word_t words[$], ref write_t expected_writes[$]);
    bit [63:0] out[$];
    int n;
    n = step_addr.size();
    for (int j = 0; j < n; j++) begin
      bit [63:0] bytes;
      for (int i = 0; i < 8; i++) begin
        channel_t ch;
        ch = channel_of(c, channels, (int'(step_chan[j]) + i) % 64);
        if (c.mac_mode[1]) bytes[8*i+:8] = float_output(words[j][i], ch, c.clamp_min, c.clamp_max, c.mac_mode[0]);
        else bytes[8*i+:8] = requantize(words[j][i], ch, c.zero_point, c.clamp_min, c.clamp_max);
      end
      out.push_back(bytes);
    end
    for (int j = 0; j < n;) begin
      write_t w;
      w.row  = step_addr[j][12:1];
      w.data = '0;
      if (j + 1 < n && step_addr[j+1][12:1] == step_addr[j][12:1] && step_addr[j+1][0] != step_addr[j][0]) begin
        w.lanes = 4'b1111;
        w.data[64*step_addr[j][0]+:64] = out[j];
        w.data[64*step_addr[j+1][0]+:64] = out[j+1];
        j += 2;
      end else begin
        w.lanes = step_addr[j][0] ? 4'b1100 : 4'b0011;
        w.data[64*step_addr[j][0]+:64] = out[j];
        j += 1;
      end
      expected_writes.push_back(w);
    end
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic bit [31:0] random_psum();
    case ($urandom % 6)
      0: return $urandom;
      1: return 32'($signed($urandom % 256) - 128);
      2: return 32'($signed($urandom % 65536) - 32768);
      3: return 32'($signed($urandom % (1 << 24)) - (1 << 23));
      4: return ($urandom % 2 == 1) ? 32'h7FFF_FFFF - ($urandom % 16) : 32'h8000_0000 + ($urandom % 16);
      default: return 32'($signed($urandom % 4096) - 2048);
    endcase
  endfunction

  // a binary32 value of any class. A psum is never below 2^-32 in magnitude
  // unless zero, so psums take exponent 95 where parameters take subnormals.
  function automatic bit [31:0] random_float(input bit subnormals);
    bit [31:0] v;
    v = $urandom;
    case ($urandom % 12)
      0: v[30:0] = '0;
      1: v[30:23] = 8'hFF;
      2: v[30:0] = {8'hFF, 23'd0};
      3: v[30:23] = subnormals ? 8'd0 : 8'd95;
      4: v[30:23] = 8'((subnormals ? 1 : 95) + $urandom % 10);  // far below every FP8 value
      5: v[30:23] = 8'(150 + $urandom % 30);  // far above
      6: v[15:0] = '0;
      default: v[30:23] = 8'(112 + $urandom % 30);
    endcase
    if (!subnormals && v[30:0] != '0 && v[30:23] < 8'd95) v[30:23] = 8'd95;
    return v;
  endfunction

  // value at an FP8 rounding boundary of one binade: a tie, or one binary32 step either side
  function automatic bit [31:0] fp8_boundary(input int exponent, input int frac_bits);
    bit [31:0] v;
    v = {1'b0, 8'(exponent + 127), 23'($urandom)};
    v[22-frac_bits] = 1'b1;
    v = v & ~((32'd1 << (22 - frac_bits)) - 1);
    case ($urandom % 3)
      0: v = v - 1;
      1: v = v + 1;
      default: ;
    endcase
    return v;
  endfunction

  // An arbitrary binary32 psum, weighted to the cases of the FP8 output.
  function automatic bit [31:0] random_psum_float(input bit e5m2);
    bit [31:0] v;
    int frac_bits;
    int min_exp;
    int max_exp;
    frac_bits = e5m2 ? 2 : 3;
    min_exp = e5m2 ? -14 : -6;
    max_exp = e5m2 ? 15 : 8;
    case ($urandom % 14)
      0: v = 32'h0;
      1: v = {1'b0, 8'd0, 23'($urandom)};  // subnormal
      2: v = {1'b0, 8'd0, 23'($urandom % 8)};
      3: v = {1'b0, 8'(1 + $urandom % 40), 23'($urandom)};  // tiny
      4: v = {1'b0, 8'hFF, 23'd0};
      5: v = {1'b0, 8'hFF, 23'($urandom) | 23'd1};  // NaN
      6: v = fp8_boundary(max_exp - int'($urandom % 2), frac_bits);  // largest finite values
      7: v = fp8_boundary(max_exp + 1, frac_bits);  // first binade past the largest
      // 448 or 57,344 and their neighbours in half steps
      8: v = e5m2 ? 32'h4760_0000 + (32'($signed($urandom % 5) - 2) << 20) :
          32'h43E0_0000 + (32'($signed($urandom % 5) - 2) << 19);
      9: v = fp8_boundary(min_exp + int'($urandom % (max_exp - min_exp + 1)), frac_bits);
      10: begin
        // subnormal FP8 range, ties of its spacing included
        v = {1'b0, 8'(min_exp - frac_bits - 1 + 127 + int'($urandom % (frac_bits + 2))), 23'($urandom)};
        if ($urandom % 2 == 1) v = v & ~((32'd1 << (21 - $urandom % 3)) - 1);
      end
      11: v = random_float(1'b1);
      default: v = random_float(1'b0);
    endcase
    v[31] = 1'($urandom);
    return v;
  endfunction

  // A psum drawn as above that is never NaN
  function automatic bit [31:0] random_psum_finite(input bit e5m2);
    bit [31:0] v;
    do v = random_psum_float(e5m2); while (v[30:23] == 8'hFF && v[22:0] != '0);
    return v;
  endfunction

  // SCALE CARRY
  // With significands a and b as integers in [2^23, 2^24), a product in
  // [2^47 - 2^22, 2^47) has 25 leading ones, so its binary32 rounding carries
  // into the next binade. The partner a = ceil((2^47 - 2^22) / b) is the only
  // candidate, and it fits for about a third of all b.
  function automatic longint carry_partner(input bit [22:0] fraction);
    longint b;
    b = (longint'(1) << 23) | longint'(fraction);
    return ((longint'(1) << 47) - (longint'(1) << 22) + b - 1) / b;
  endfunction

  // a scale near 1.0 whose significand has a carry partner
  function automatic bit [31:0] carry_scale();
    bit [22:0] fraction;
    do fraction = 23'($urandom);
    while (carry_partner(fraction) * ((longint'(1) << 23) | longint'(fraction)) >= (longint'(1) << 47));
    return {1'($urandom), 8'(124 + $urandom % 7), fraction};
  endfunction

  // a psum near 1.0 whose product with the scale rounds up to a power of two
  function automatic bit [31:0] carry_psum(input bit [31:0] scale);
    return {1'($urandom), 8'(124 + $urandom % 7), 23'(carry_partner(scale[22:0]))};
  endfunction

  function automatic channel_t random_channel();
    channel_t c;
    c.scale = random_float(1'b1);
    c.bias = ($urandom % 4 == 0) ? $urandom : 32'($signed($urandom % 8192) - 4096);
    c.multiplier = 16'($urandom);
    case ($urandom % 8)
      0: c.shift = 6'($urandom);
      1: c.shift = 6'd0;
      2: c.shift = 6'd63;
      default: c.shift = 6'(8 + $urandom % 24);
    endcase
    return c;
  endfunction

  // psum of one lane that makes the scaled value an exact tie under its channel shift
  function automatic bit [31:0] tie_psum(input channel_t c);
    int t;
    int k;
    bit [31:0] odd;
    if (c.shift == 0) return random_psum();
    t = 0;
    while ((1 << (t + 1)) <= int'(c.multiplier) && t < 15) t++;
    k = int'(c.shift) - 1 - t;
    if (k < 0 || k > 29 || c.multiplier != 16'(1 << t)) return random_psum();
    odd = ($urandom % (1 << (30 - k))) | 32'd1;
    if ($urandom % 2 == 1) odd = -odd;
    return 32'(odd << k);
  endfunction

  // a legal, active configuration with a random nest
  function automatic tile_cfg_t random_cfg(input int node);
    tile_cfg_t c;
    bit [7:0] low;
    bit [7:0] high;
    c.enable = 1'b1;
    c.node_mask = 8'($urandom) | 8'(1 << node);
    c.drain_dest = 2'd0;
    c.psum_route = 32'h0;
    c.out_base = 13'($urandom);
    c.out_streaming = 1'($urandom);
    c.zero_point = 8'($urandom);
    low = 8'($urandom);
    high = 8'($urandom);
    if ($signed(low) > $signed(high)) {low, high} = {high, low};
    c.clamp_min = ($urandom % 3 == 0) ? 8'h80 : low;
    c.clamp_max = ($urandom % 3 == 0) ? 8'h7F : high;
    if ($signed(c.clamp_min) > $signed(c.clamp_max)) c.clamp_max = 8'h7F;
    for (int l = 0; l < 4; l++) begin
      c.count_m1[l]   = ($urandom % 3 == 0) ? 8'd0 : 8'($urandom % 4);
      c.out_stride[l] = 16'($signed($urandom % 9) - 4);
      c.chan_step[l]  = 6'($urandom);
    end
    c.chan_base = 6'($urandom);
    c.param_base = 12'($urandom);
    c.param_streaming = 1'($urandom);
    c.param_channels = 7'd64;
    c.mac_mode = 2'd0;
    c.pool_enable = 1'b0;
    return c;
  endfunction

  // a pooling layer: the output nest writes the block as (y, x, group) units
  function automatic tile_cfg_t random_pool_cfg(input tile_cfg_t base);
    tile_cfg_t c;
    int k;
    int s;
    int w;
    int h;
    int g;
    c = base;
    c.pool_enable = 1'b1;
    c.pool_average = $urandom % 2 == 1;
    c.pool_window3 = 1'($urandom);
    c.pool_stride_m1 = 2'($urandom % 3);
    c.pool_count_pad = 1'($urandom);
    k = c.pool_window3 ? 3 : 2;
    s = int'(c.pool_stride_m1) + 1;
    c.pad_top = 2'($urandom % k);
    c.pad_left = 2'($urandom % k);
    w = 1 + $urandom % 7;
    h = 1 + $urandom % 5;
    g = 1 + $urandom % 3;
    c.in_width_m1 = 8'(w - 1);
    c.in_height_m1 = 8'(h - 1);
    c.groups_m1 = 3'(g - 1);
    c.out_width_m1 = 8'($urandom % ((w - 1 + int'(c.pad_left)) / s + 1));
    c.out_height_m1 = 8'($urandom % ((h - 1 + int'(c.pad_top)) / s + 1));
    c.count_m1 = {8'(g - 1), 8'(w - 1), 8'(h - 1), 8'd0};
    c.out_stride = {16'd1, 16'(g), 16'(w * g), 16'd0};
    c.chan_step = {6'd8, 6'd0, 6'd0, 6'd0};
    c.pool_sparse = 1'b0;
    c.pool_across = 1'b0;
    c.skip_first = '0;
    c.extra_last = '0;
    c.row_tiles_m1 = '0;
    c.level0_m1 = '0;
    c.cut_columns = $urandom % 2 == 0 ? 8'd0 : 8'($urandom % w);
    c.cut_rows = $urandom % 2 == 0 ? 8'd0 : 8'($urandom % h);
    return c;
  endfunction

  // Pooling across row tiles of a streaming block. Every window of a middle
  // row tile stays within the previous and the current block.
  function automatic tile_cfg_t random_rows_cfg(input tile_cfg_t base);
    tile_cfg_t c;
    int k;
    int s;
    int w;
    int h;
    int g;
    int t;
    int origin;
    int rows;
    c = random_pool_cfg(base);
    c.out_streaming = 1'b1;
    c.out_base = {1'($urandom), 12'($urandom % 3072)};  // block and pooled rows stay in one bank
    c.pool_across = 1'b1;
    c.pool_sparse = 1'($urandom);
    k = c.pool_window3 ? 3 : 2;
    s = int'(c.pool_stride_m1) + 1;
    w = int'(c.in_width_m1) + 1;
    g = int'(c.groups_m1) + 1;
    t = c.pool_sparse ? 2 * g : g;
    do begin
      h = 1 + $urandom % 4;
      origin = $urandom % 4;
    end while (origin > h || h - k + origin < 0);
    rows = (h - k + origin) / s + 1;
    c.in_height_m1 = 8'(h - 1);
    c.pad_top = 2'(origin);
    c.out_height_m1 = 8'($urandom % rows);
    c.skip_first = 2'($urandom % (int'(c.out_height_m1) + 1));
    c.extra_last = 2'($urandom % 4);
    c.row_tiles_m1 = 8'($urandom % 4);
    c.cut_rows = $urandom % 2 == 0 ? 8'd0 : 8'($urandom % h);
    c.count_m1 = {8'(g - 1), 8'(w - 1), 8'(h - 1), 8'd0};
    c.out_stride = {16'd1, 16'(t), 16'(w * t), 16'd0};
    return c;
  endfunction

  // R[n] of the pooling average
  function automatic int pool_reciprocal(input int n);
    int table_r[10];
    table_r = '{0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641};
    return table_r[n];
  endfunction

  // one pooled byte from the window's unpadded bytes, in window order
  function automatic bit [7:0] pool_byte(input tile_cfg_t c, input bit [7:0] values[$], input int window_size);
    if (c.pool_average && c.mac_mode[1]) begin
      real d;
      bit pos_inf;
      bit neg_inf;
      int n;
      d = 0.0;
      pos_inf = 1'b0;
      neg_inf = 1'b0;
      foreach (values[e]) begin
        real x;
        x = fp8_real(values[e], c.mac_mode[0]);
        if (real_is_nan(x)) return 8'h7F;
        if (real_is_inf(x)) begin
          if (x > 0.0) pos_inf = 1'b1;
          else neg_inf = 1'b1;
        end else begin
          d = d + x;
        end
      end
      if (pos_inf && neg_inf) return 8'h7F;
      if (pos_inf) return 8'h7B;
      if (neg_inf) return 8'hFB;
      n = c.pool_count_pad ? window_size : values.size();
      if (n == 0) return 8'h00;
      // below 2^53 in units of 2^-31, so the product is exact in double precision
      return fp8_code(d * real'(pool_reciprocal(n)) / 32768.0, c.mac_mode[0]);
    end else if (!c.pool_average) begin
      bit [7:0] best;
      if (values.size() == 0) return 8'h00;
      if (c.mac_mode[1]) begin
        foreach (values[e]) if (real_is_nan(fp8_real(values[e], c.mac_mode[0]))) return 8'h7F;
        best = values[0];
        foreach (values[e]) if (fp8_real(values[e], c.mac_mode[0]) > fp8_real(best, c.mac_mode[0])) best = values[e];
      end else begin
        best = values[0];
        foreach (values[e]) if ($signed(values[e]) > $signed(best)) best = values[e];
      end
      return best;
    end else begin
      longint d;
      longint p;
      longint low;
      longint remainder;
      longint q;
      int n;
      d = 0;
      foreach (values[e]) d += longint'($signed(values[e])) - longint'($signed(c.zero_point));
      n = c.pool_count_pad ? window_size : values.size();
      p = d * longint'(pool_reciprocal(n));
      low = p >>> 15;
      remainder = p - (low <<< 15);
      if (remainder > 16384 || (remainder == 16384 && low[0])) q = low + 1;
      else q = low;
      q = q + longint'($signed(c.zero_point));
      if (q > 127) q = 127;
      if (q < -128) q = -128;
      return 8'(q);
    end
  endfunction

  // an FP8 configuration with a clamp range ordered both by value and as signed bytes
  function automatic tile_cfg_t random_float_cfg(input int node);
    tile_cfg_t c;
    bit e5m2;
    c = random_cfg(node);
    e5m2 = 1'($urandom);
    c.mac_mode = {1'b1, e5m2};
    case ($urandom % 4)
      0: {c.clamp_min, c.clamp_max} = {8'h00, e5m2 ? 8'h7B : 8'h7E};  // ReLU
      1: {c.clamp_min, c.clamp_max} = {e5m2 ? 8'hFB : 8'hFE, e5m2 ? 8'h7B : 8'h7E};
      default: begin
        bit [7:0] a;
        bit [7:0] b;
        do begin
          a = 8'($urandom);
          b = 8'($urandom);
        end while (real_is_nan(fp8_real(a, e5m2)) || real_is_nan(fp8_real(b, e5m2))
            || fp8_real(a, e5m2) > fp8_real(b, e5m2) || $signed(a) > $signed(b));
        {c.clamp_min, c.clamp_max} = {a, b};
      end
    endcase
    return c;
  endfunction

endpackage
