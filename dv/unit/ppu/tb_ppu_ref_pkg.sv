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
  } tile_cfg_t;

  typedef struct {
    bit [31:0] bias;
    bit [15:0] multiplier;
    bit [5:0]  shift;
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
        bytes[8*i+:8] = requantize(words[j][i], channel_of(c, channels, (int'(step_chan[j]) + i) % 64), c.zero_point,
                                   c.clamp_min, c.clamp_max);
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

  function automatic channel_t random_channel();
    channel_t c;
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
    return c;
  endfunction

endpackage
