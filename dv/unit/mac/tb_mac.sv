`include "cn_stop_on_fail.svh"

module tb_mac;
  import cn_pkg::*;

  import "DPI-C" function int tb_fp8_lane(
    input int e5m2,
    input int x,
    input int w,
    input int old,
    input int init
  );

  localparam int unsigned LANE_W = 32;
  localparam int unsigned PAIR_W = 2 * PSUM_WORD_W;
  localparam int unsigned RANDOM_VECTORS = 20000;
  localparam int unsigned MIN_ZERO_WEIGHT_SPECIALS = 200;  // C-reference lanes per mode

  localparam logic [1:0] MODE_INT8 = 2'd0;
  localparam logic [1:0] MODE_INT4 = 2'd1;
  localparam logic [1:0] MODE_E4M3 = 2'd2;
  localparam logic [1:0] MODE_E5M2 = 2'd3;

  localparam int unsigned INT_LATENCY = 2;  // mul_valid cycle to result cycle
  localparam int unsigned FP8_LATENCY = 5;

  typedef struct {
    logic [NOC_ENTRY_W-1:0] iact;
    logic [NOC_ENTRY_W-1:0] weight;
    logic [2:0]             iact_byte;
    logic                   init;
    logic [PAIR_W-1:0]      old;
    logic [LANES-1:0]       zero_lanes;  // FP8 lanes with a hand-written result
  } vector_t;

  typedef struct {
    vector_t     v;
    int unsigned issued;
  } flight_t;

  logic                   clk;
  logic                   rst_n;
  cn_mac_mode_e           mode;
  logic                   elementwise;
  logic                   mul_valid;
  logic [NOC_ENTRY_W-1:0] iact;
  logic [            2:0] iact_byte;
  logic [NOC_ENTRY_W-1:0] weight;
  logic                   acc_valid;
  logic                   acc_init;
  logic [     PAIR_W-1:0] psum_old;
  logic [     PAIR_W-1:0] psum_new;

  int                     passed;
  int                     failed;
  int unsigned            seed;
  int unsigned            cycle;
  logic [            1:0] run_mode;
  logic                   run_elementwise;
  vector_t                vectors         [$];
  int unsigned            zero_weight_nan [4];
  int unsigned            zero_weight_inf [4];

  cn_mac u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .mode       (mode),
      .elementwise(elementwise),
      .mul_valid  (mul_valid),
      .iact       (iact),
      .iact_byte  (iact_byte),
      .weight     (weight),
      .acc_valid  (acc_valid),
      .acc_init   (acc_init),
      .psum_old   (psum_old),
      .psum_new   (psum_new)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // REFERENCE
  function automatic logic is_fp8(input logic [1:0] m);
    return m == MODE_E4M3 || m == MODE_E5M2;
  endfunction

  function automatic int signed_nibble(input logic [NOC_ENTRY_W-1:0] word, input int k);
    return int'($signed(word[4*k+:4]));
  endfunction

  // bits of psum_new that the mode defines
  function automatic logic [PAIR_W-1:0] checked_bits(input logic [1:0] m, input logic ew);
    if (m == MODE_INT4 && !ew) return '1;
    return {{PSUM_WORD_W{1'b0}}, {PSUM_WORD_W{1'b1}}};
  endfunction

  function automatic logic [PAIR_W-1:0] expected(input vector_t v, input logic [1:0] m, input logic ew);
    logic [PAIR_W-1:0] result;
    result = '0;
    if (m == MODE_INT4 && !ew) begin
      int x;
      x = int'($signed(v.iact[8*v.iact_byte+:8]));
      for (int k = 0; k < 2 * LANES; k++) begin
        logic [31:0] product;
        product = 32'(x * signed_nibble(v.weight, k));
        result[LANE_W*k+:LANE_W] = v.init ? product : v.old[LANE_W*k+:LANE_W] + product;
      end
      return result;
    end
    for (int i = 0; i < LANES; i++) begin
      logic [7:0] x;
      logic [31:0] product;
      x = ew ? v.iact[8*i+:8] : v.iact[8*v.iact_byte+:8];
      if (is_fp8(m) && v.zero_lanes[i]) begin
        result[LANE_W*i+:LANE_W] = v.init ? 32'h8000_0000 : v.old[LANE_W*i+:LANE_W];
        continue;
      end
      if (is_fp8(m)) begin
        result[LANE_W*i+:LANE_W] = 32'(tb_fp8_lane(int'(m == MODE_E5M2), int'(x), int'(v.weight[8*i+:8]),
                                                   int'(v.old[LANE_W*i+:LANE_W]), int'(v.init)));
        continue;
      end
      if (m == MODE_INT4) product = 32'(int'($signed(x)) * signed_nibble(v.weight, i));
      else product = 32'(int'($signed(x)) * int'($signed(v.weight[8*i+:8])));
      result[LANE_W*i+:LANE_W] = v.init ? product : v.old[LANE_W*i+:LANE_W] + product;
    end
    return result;
  endfunction

  function automatic logic fp8_nan(input logic [7:0] value, input logic [1:0] m);
    if (m == MODE_E5M2) return value[6:2] == 5'h1F && value[1:0] != '0;
    return value[6:0] == 7'h7F;
  endfunction

  function automatic logic fp8_infinite(input logic [7:0] value, input logic [1:0] m);
    return m == MODE_E5M2 && value[6:0] == 7'h7C;
  endfunction

  // C-reference lanes where a zero weight met a NaN or infinite iact
  function automatic void count_zero_weight_specials(input vector_t v, input logic [1:0] m, input logic ew);
    for (int i = 0; i < LANES; i++) begin
      logic [7:0] x;
      x = ew ? v.iact[8*i+:8] : v.iact[8*v.iact_byte+:8];
      if (v.zero_lanes[i] || v.weight[8*i+:7] != '0) continue;
      if (fp8_nan(x, m)) zero_weight_nan[m]++;
      if (fp8_infinite(x, m)) zero_weight_inf[m]++;
    end
  endfunction

  // STIMULUS
  function automatic logic [31:0] random_int_lane();
    case ($urandom_range(0, 5))
      0: return 32'h7FFF_FFFF - $urandom_range(0, 20000);
      1: return 32'h8000_0000 + $urandom_range(0, 20000);
      2: return 32'hFFFF_FFFF - $urandom_range(0, 20000);
      3: return $urandom_range(0, 20000);
      default: return $urandom;
    endcase
  endfunction

  // A psum that the datapath can hold: zero, infinity, NaN, or a multiple of
  // 2^-32 of magnitude at least 2^-32. FP32 subnormals never reach a psum.
  function automatic logic [31:0] random_fp32_lane();
    logic [31:0] value;
    int exponent;
    value = $urandom;
    case ($urandom_range(0, 9))
      0: return {value[31], 31'h0};
      1: return {value[31], 8'hFF, 23'h0};
      2: return $urandom_range(0, 1) == 0 ? 32'h7FC0_0000 : {value[31], 8'hFF, 1'b1, value[21:0]};
      3: return {value[31], 8'hFE, 7'h7F, value[15:0]};
      4: begin
        exponent = $urandom_range(95, 117);
        value[30:23] = 8'(exponent);
        value[22:0] &= ~23'((1 << (117 - exponent + 1)) - 1);
        return value;
      end
      5: begin
        value[30:23] = 8'($urandom_range(118, 160));
        return value;
      end
      default: begin
        value[30:23] = 8'($urandom_range(118, 254));
        return value;
      end
    endcase
  endfunction

  function automatic logic [7:0] random_byte();
    case ($urandom_range(0, 9))
      0: return 8'h80;
      1: return 8'h7F;
      2: return 8'h00;
      3: return 8'hFF;
      4: return 8'h7C;
      5: return 8'hFC;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic vector_t random_vector(input logic [1:0] m);
    vector_t v;
    for (int i = 0; i < LANES; i++) begin
      v.iact[8*i+:8]   = random_byte();
      v.weight[8*i+:8] = random_byte();
    end
    for (int k = 0; k < 2 * LANES; k++) v.old[LANE_W*k+:LANE_W] = is_fp8(m) ? random_fp32_lane() : random_int_lane();
    v.iact_byte = 3'($urandom);
    v.init = ($urandom_range(0, 3) == 0);
    v.zero_lanes = '0;
    return v;
  endfunction

  function automatic vector_t corner_vector(input logic [7:0] x, input logic [7:0] w, input logic [31:0] old,
                                            input logic init);
    vector_t v;
    v.iact = {LANES{x}};
    v.weight = {LANES{w}};
    v.old = {(2 * LANES) {old}};
    v.iact_byte = 3'($urandom);
    v.init = init;
    v.zero_lanes = '0;
    return v;
  endfunction

  // DRIVER AND CHECK
  // One vector enters per mul_valid, and its operands are replaced by noise
  // in the next cycle. In the FP8 modes psum_old is held for two cycles and
  // steps are at least two cycles apart. Between results psum_new must hold
  // the last one, except that an FP8 step may show lanes 0-3 of its result
  // one cycle early.
  task automatic run_vectors(input logic [1:0] m, input logic ew);
    flight_t flights[$];
    logic [PAIR_W-1:0] last;
    logic [PAIR_W-1:0] mask;
    logic [PAIR_W-1:0] hold_mask;
    logic have_last;
    int unsigned latency;
    int unsigned last_issue;
    logic fp8;

    fp8 = is_fp8(m);
    latency = fp8 ? FP8_LATENCY : INT_LATENCY;
    mask = checked_bits(m, ew);
    have_last = 1'b0;
    last_issue = 0;
    run_mode = m;
    run_elementwise = ew;
    mode = cn_mac_mode_e'(m);
    elementwise = ew;

    while (vectors.size() > 0 || flights.size() > 0) begin
      logic issue;
      logic result_due;
      flight_t entering;
      vector_t accumulating;
      logic have_acc;
      logic have_old;
      vector_t old_source;

      @(negedge clk);

      // CHECK
      result_due = flights.size() > 0 && cycle == flights[0].issued + latency;
      hold_mask = mask;
      foreach (flights[j]) if (fp8 && cycle == flights[j].issued + FP8_LATENCY - 1) hold_mask[127:0] = '0;
      if (result_due) begin
        flight_t done;
        logic [PAIR_W-1:0] want;
        done = flights.pop_front();
        want = expected(done.v, m, ew);
        if (fp8) count_zero_weight_specials(done.v, m, ew);
        if ((psum_new & mask) === (want & mask)) passed++;
        else begin
          failed++;
          $display("FAIL mode %0d elementwise %0b: iact %h weight %h byte %0d init %0b old %h got %h expected %h",
                   m, ew, done.v.iact, done.v.weight, done.v.iact_byte, done.v.init, done.v.old, psum_new & mask,
                   want & mask);
          `CN_STOP_ON_FAIL(passed, failed)
        end
        last = want;
        have_last = 1'b1;
      end else if (have_last) begin
        if ((psum_new & hold_mask) === (last & hold_mask)) passed++;
        else begin
          failed++;
          $display("FAIL mode %0d: psum_new changed between results, got %h held %h", m, psum_new & hold_mask,
                   last & hold_mask);
          `CN_STOP_ON_FAIL(passed, failed)
        end
      end

      // DRIVE
      issue = vectors.size() > 0 && $urandom_range(0, 4) != 0 && (!fp8 || flights.size() == 0 ||
                                                                   cycle > last_issue + 1);
      have_acc = 1'b0;
      have_old = 1'b0;
      foreach (flights[j]) begin
        if (cycle == flights[j].issued + 1) begin
          accumulating = flights[j].v;
          have_acc = 1'b1;
        end
        if (cycle == flights[j].issued + 1 || (fp8 && cycle == flights[j].issued + 2)) begin
          old_source = flights[j].v;
          have_old = 1'b1;
        end
      end
      if (issue) begin
        entering.v = vectors.pop_front();
        entering.issued = cycle;
        flights.push_back(entering);
        last_issue = cycle;
      end
      mul_valid = issue;
      iact = issue ? entering.v.iact : {$urandom, $urandom};
      weight = issue ? entering.v.weight : {$urandom, $urandom};
      iact_byte = issue ? entering.v.iact_byte : 3'($urandom);
      acc_valid = have_acc;
      acc_init = have_acc ? accumulating.init : 1'($urandom);
      psum_old = have_old ? old_source.old : {16{$urandom}};
    end
    @(negedge clk);
    mul_valid = 1'b0;
    acc_valid = 1'b0;
    repeat (FP8_LATENCY + 2) @(negedge clk);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // SWEEPS
  task automatic int8_vectors();
    vectors.push_back(corner_vector(8'h80, 8'h80, 32'd0, 1'b1));
    vectors.push_back(corner_vector(8'h80, 8'h7F, 32'd0, 1'b1));
    vectors.push_back(corner_vector(8'h7F, 8'h80, 32'd5, 1'b0));
    vectors.push_back(corner_vector(8'h00, 8'h80, 32'h1234_5678, 1'b0));
    vectors.push_back(corner_vector(8'h80, 8'h80, 32'h7FFF_FFFF, 1'b0));
    vectors.push_back(corner_vector(8'h80, 8'h7F, 32'h8000_0000, 1'b0));
    vectors.push_back(corner_vector(8'hFF, 8'hFF, 32'hFFFF_FFFF, 1'b0));

    // Distinct bytes show which iact byte each lane used.
    for (int b = 0; b < 8; b++) begin
      vector_t v;
      v = random_vector(MODE_INT8);
      v.iact = 64'h0807_0605_0403_0201;
      v.weight = 64'h1112_1314_1516_1718;
      v.iact_byte = 3'(b);
      v.init = 1'b1;
      vectors.push_back(v);
    end
  endtask

  // Every iact byte meets every INT4 weight value in every nibble position.
  task automatic int4_vectors();
    for (int x = 0; x < 256; x++) begin
      for (int rotation = 0; rotation < 16; rotation++) begin
        vector_t v;
        v = random_vector(MODE_INT4);
        v.iact = {$urandom, $urandom};
        v.iact_byte = 3'($urandom);
        v.iact[8*v.iact_byte+:8] = 8'(x);
        for (int k = 0; k < 16; k++) v.weight[4*k+:4] = 4'(k + rotation);
        v.init = (rotation % 4 == 0);
        vectors.push_back(v);
        for (int i = 0; i < LANES; i++) v.iact[8*i+:8] = 8'(x + 37 * i);
        vectors.push_back(v);
      end
    end
  endtask

  // Every byte pattern meets every byte pattern, eight weights per vector.
  task automatic fp8_product_vectors();
    for (int x = 0; x < 256; x++) begin
      for (int group = 0; group < 32; group++) begin
        vector_t v;
        v = random_vector(MODE_E4M3);
        v.iact_byte = 3'($urandom);
        for (int i = 0; i < LANES; i++) begin
          v.iact[8*i+:8]   = 8'(x + 29 * i);
          v.weight[8*i+:8] = 8'(8 * group + i);
        end
        v.iact[8*v.iact_byte+:8] = 8'(x);
        v.init = (group % 2 == 0);
        vectors.push_back(v);
      end
    end
  endtask

  // Zero weights of both signs against every class of iact byte. Zero-weight
  // lanes expect -0 on init and the old psum otherwise, written here rather
  // than taken from the C reference. The odd lanes of the mixed vectors carry
  // a normal weight and use the C reference.
  task automatic fp8_zero_weight_vectors(input logic [1:0] m);
    logic [7:0] iacts[$];
    logic [31:0] olds[8];
    logic [7:0] normal_weight;

    if (m == MODE_E5M2) begin
      iacts = '{8'h7F, 8'hFF, 8'h7D, 8'hFE, 8'h7C, 8'hFC, 8'h00, 8'h80, 8'h01, 8'h83, 8'h3C, 8'hFB, 8'h04};
      normal_weight = 8'hBC;
    end else begin
      iacts = '{8'h7F, 8'hFF, 8'h00, 8'h80, 8'h01, 8'h87, 8'h38, 8'hFE, 8'h08, 8'h7E};
      normal_weight = 8'hB8;
    end
    olds = '{32'h0000_0000, 32'h8000_0000, 32'h3FC0_0000, 32'hD000_1234, 32'h7F80_0000, 32'hFF80_0000,
             32'h7FC0_0000, 32'h0080_0000};

    for (int start = 0; start < iacts.size(); start++) begin
      for (int pattern = 0; pattern < 3; pattern++) begin
        for (int init = 0; init < 2; init++) begin
          for (int half = 0; half < 2; half++) begin
            vector_t v;
            v = random_vector(m);
            for (int i = 0; i < LANES; i++) begin
              v.iact[8*i+:8] = iacts[(start+i)%iacts.size()];
              v.weight[8*i+:8] = (pattern == 2 ? i % 2 == 1 : pattern == 1) ? 8'h80 : 8'h00;
              v.old[LANE_W*i+:LANE_W] = olds[(start+i)%8];
            end
            v.iact_byte = 3'(start);
            v.init = 1'(init);
            v.zero_lanes = '1;
            if (half == 1) begin
              v.zero_lanes = 8'h55;
              for (int i = 1; i < LANES; i += 2) v.weight[8*i+:8] = normal_weight;
            end
            vectors.push_back(v);
          end
        end
      end
    end
  endtask

  task automatic random_vectors(input logic [1:0] m, input int count);
    for (int n = 0; n < count; n++) vectors.push_back(random_vector(m));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    zero_weight_nan = '{default: 0};
    zero_weight_inf = '{default: 0};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    mode = cn_mac_mode_e'(MODE_INT8);
    mul_valid = 1'b0;
    acc_valid = 1'b0;
    acc_init = 1'b0;
    elementwise = 1'b0;
    iact = '0;
    weight = '0;
    iact_byte = '0;
    psum_old = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // INT8
    for (int ew = 0; ew < 2; ew++) begin
      int8_vectors();
      random_vectors(MODE_INT8, RANDOM_VECTORS / 2);
      run_vectors(MODE_INT8, 1'(ew));
    end

    // INT4 WEIGHTS
    for (int ew = 0; ew < 2; ew++) begin
      int4_vectors();
      random_vectors(MODE_INT4, RANDOM_VECTORS / 2);
      run_vectors(MODE_INT4, 1'(ew));
    end

    // FP8
    for (int m = int'(MODE_E4M3); m <= int'(MODE_E5M2); m++) begin
      for (int ew = 0; ew < 2; ew++) begin
        fp8_zero_weight_vectors(2'(m));
        fp8_product_vectors();
        random_vectors(2'(m), RANDOM_VECTORS / 4);
        run_vectors(2'(m), 1'(ew));
      end
    end

    // ZERO WEIGHT REACH
    for (int m = int'(MODE_E4M3); m <= int'(MODE_E5M2); m++) begin
      $display("mode %0d: %0d C-reference lanes of a zero weight and a NaN iact, %0d of an infinite iact", m,
               zero_weight_nan[m], zero_weight_inf[m]);
      if (zero_weight_nan[m] >= MIN_ZERO_WEIGHT_SPECIALS) passed++;
      else begin
        failed++;
        $display("FAIL mode %0d: %0d C-reference lanes with a zero weight and a NaN iact", m, zero_weight_nan[m]);
      end
      if (m == int'(MODE_E4M3)) continue;
      if (zero_weight_inf[m] >= MIN_ZERO_WEIGHT_SPECIALS) passed++;
      else begin
        failed++;
        $display("FAIL mode %0d: %0d C-reference lanes with a zero weight and an infinite iact", m, zero_weight_inf[m]);
      end
    end

    // MODE CHANGES
    for (int n = 0; n < 12; n++) begin
      logic [1:0] m;
      m = 2'($urandom);
      random_vectors(m, 200);
      run_vectors(m, 1'($urandom));
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
