// ============================================================================
// tb_cordic.sv
// CORDIC against double precision and the specified recurrence
// ============================================================================

module tb_cordic;

  import glj_pkg::*;
  import glj_tb_pkg::*;
  import glj_freq_model_pkg::*;

  localparam int TAG_W = 2;
  localparam int SWEEP_POINTS = 65536;
  localparam int RANDOM_VECTORS = 100000;
  localparam int SMALL_GRID = 64;
  localparam real SMALL_MAG = 64.0;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam real IN_MAX = 134217727.0;
  localparam real GRID_RADIUS = 67108864.0;
  localparam real ANGLE_LIMIT_LSB = 2.0;
  localparam real MAG_LIMIT_LSB = 1.0;
  localparam longint IN_MIN = -134217728;
  localparam longint IN_TOP = 134217727;
  localparam int UNIFORM_VECTORS = 100000;
  localparam int SPLIT_VECTORS = 50000;
  localparam longint SATURATION_SPAN = 40;
  localparam longint SATURATION_EDGE = 134216704;
  localparam longint SATURATION_DIAGONAL = 94906266;
  localparam int ROUNDING_STEPS = 2048;
  localparam int POWER_VECTORS = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                      in_valid;
  logic signed [  ACC_W-1:0] in_x;
  logic signed [  ACC_W-1:0] in_y;
  logic        [  TAG_W-1:0] in_tag;
  logic                      out_valid;
  logic        [  TAG_W-1:0] out_tag;
  logic        [ANGLE_W-1:0] out_angle;
  logic        [  MAG_W-1:0] out_mag;

  glj_cordic #(
      .IN_W (ACC_W),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_x    (in_x),
      .i_y    (in_y),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_tag  (out_tag),
      .o_angle(out_angle),
      .o_mag  (out_mag)
  );

  // ==========================================================================
  // Expected values
  // ==========================================================================

  typedef enum logic [TAG_W-1:0] {
    KIND_ANY  = 2'd0,
    KIND_GRID = 2'd1,
    KIND_ZERO = 2'd2
  } kind_e;

  typedef struct {
    real    angle_lsb;
    real    mag;
    int     grid_angle;
    kind_e  kind;
    longint x;
    longint y;
    longint spec_mag;
    longint spec_angle;
  } expect_t;

  TestResult result;
  expect_t   expected          [$];
  real       worst_angle;
  real       worst_small;
  real       worst_mag;
  int        outputs;
  int        spec_mag_errors;
  int        spec_angle_errors;
  int        saturated;
  longint    spec_peak;

  // ==========================================================================
  // Specified recurrence
  // ==========================================================================

  // Division stands in for every shift, so nothing is shared with the RTL
  // expressions
  localparam int SPEC_ITER = 16;
  localparam longint SPEC_GAIN = 159188;
  localparam longint SPEC_MAG_MAX = 65535;
  localparam longint SPEC_TURN = 64'sd16777216;
  localparam longint SPEC_ANGLE_STEPS = 64'sd65536;
  localparam longint SPEC_WORD_LIMIT = 64'sd16777216;
  localparam longint SPEC_ATAN[SPEC_ITER] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };

  typedef struct {
    longint magnitude;
    longint angle;
    longint peak;
  } spec_result_t;

  function automatic longint pow2(int exponent);
    return 64'sd1 << exponent;
  endfunction

  // floor(value / divisor) for a positive divisor
  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value < 0 && quotient * divisor != value) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic longint floor_mod(longint value, longint divisor);
    return value - floor_div(value, divisor) * divisor;
  endfunction

  function automatic spec_result_t spec_cordic(longint re, longint im);
    spec_result_t result_value;
    longint       big_x;
    longint       big_y;
    longint       span;
    longint       bound;
    longint       x;
    longint       y;
    longint       z;
    longint       next_x;
    longint       next_y;
    longint       direction;
    longint       product;
    longint       rounded;
    int           shift;
    int           log2_span;

    // Half-plane
    if (re < 0) begin
      big_x = -re;
      big_y = -im;
      z     = SPEC_TURN / 2;
    end else begin
      big_x = re;
      big_y = im;
      z     = 0;
    end

    // Normalisation
    if (big_y >= 0) begin
      span = (big_x > big_y) ? big_x : big_y;
    end else begin
      span = (big_x > -big_y - 1) ? big_x : -big_y - 1;
    end
    shift = 27;
    if (span > 0) begin
      log2_span = 0;
      bound     = 2;
      while (bound <= span) begin
        log2_span++;
        bound = bound * 2;
      end
      shift = 27 - log2_span;
    end
    if (shift >= 6) begin
      x = big_x * pow2(shift - 6);
      y = big_y * pow2(shift - 6);
    end else begin
      x = floor_div(big_x, pow2(6 - shift));
      y = floor_div(big_y, pow2(6 - shift));
    end

    // Iterations
    result_value.peak = 0;
    for (int step = 0; step < SPEC_ITER; step++) begin
      direction = (y >= 0) ? 1 : -1;
      next_x = x + direction * floor_div(y, pow2(step));
      next_y = y - direction * floor_div(x, pow2(step));
      z = floor_mod(z + direction * SPEC_ATAN[step], SPEC_TURN);
      x = next_x;
      y = next_y;
      if (x > result_value.peak) result_value.peak = x;
      if (-x > result_value.peak) result_value.peak = -x;
      if (y > result_value.peak) result_value.peak = y;
      if (-y > result_value.peak) result_value.peak = -y;
    end

    // Gain, rounding and saturation
    product = floor_div(x, pow2(5)) * SPEC_GAIN;
    rounded = floor_div(product + pow2(17 + shift), pow2(18 + shift));
    result_value.magnitude = (rounded > SPEC_MAG_MAX) ? SPEC_MAG_MAX : rounded;

    // Angle
    result_value.angle = floor_mod(floor_div(z + pow2(7), pow2(8)), SPEC_ANGLE_STEPS);
    return result_value;
  endfunction

  function automatic real clamp_in(real value);
    if (value > IN_MAX) return IN_MAX;
    if (value < -IN_MAX - 1.0) return -IN_MAX - 1.0;
    return value;
  endfunction

  typedef struct {
    longint x;
    longint y;
    kind_e  kind;
  } vector_t;

  vector_t pending[$];

  task automatic send(longint x, longint y, kind_e kind, int grid_angle);
    expect_t                  item;
    vector_t                  vector;
    spec_result_t             spec;
    logic signed  [ACC_W-1:0] in_re;
    logic signed  [ACC_W-1:0] in_im;

    in_re = ACC_W'(x);
    in_im = ACC_W'(y);
    spec = spec_cordic(longint'(in_re), longint'(in_im));
    item.spec_mag = spec.magnitude;
    item.spec_angle = spec.angle;
    if (spec.peak > spec_peak) spec_peak = spec.peak;
    if (spec.magnitude == SPEC_MAG_MAX) saturated++;

    item.x = x;
    item.y = y;
    item.kind = (x == 0 && y == 0) ? KIND_ZERO : kind;
    item.grid_angle = grid_angle;
    item.angle_lsb = angle_turns(ACC_W'(x), ACC_W'(y)) * ANGLE_SCALE;
    item.mag = mag_units(ACC_W'(x), ACC_W'(y));
    expected.push_back(item);
    vector.x = x;
    vector.y = y;
    vector.kind = item.kind;
    pending.push_back(vector);
    while (pending.size() > 16) begin
      @(posedge clk);
    end
  endtask

  // One vector per clock from the pending queue
  always @(posedge clk) begin
    if (rst_n && pending.size() != 0) begin
      vector_t vector;
      vector = pending.pop_front();
      in_valid <= 1'b1;
      in_x <= ACC_W'(vector.x);
      in_y <= ACC_W'(vector.y);
      in_tag <= vector.kind;
    end else begin
      in_valid <= 1'b0;
    end
  end

  // Uniform in [-2^exponent, 2^exponent)
  function automatic longint random_signed(int exponent);
    longint draw;
    draw = (longint'($urandom()) << 32) | longint'($urandom());
    return floor_mod(draw, pow2(exponent + 1)) - pow2(exponent);
  endfunction

  task automatic send_polar(real radius, real turns, kind_e kind, int grid_angle);
    longint x;
    longint y;
    x = longint'($floor(clamp_in(radius * $cos(TWO_PI * turns)) + 0.5));
    y = longint'($floor(clamp_in(radius * $sin(TWO_PI * turns)) + 0.5));
    send(x, y, kind, grid_angle);
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t item;
      real error;
      outputs++;
      if (expected.size() == 0) begin
        result.fail("output without input");
      end else begin
        item = expected.pop_front();
        result.check(out_tag == item.kind, $sformatf("tag %0d expected %0d", out_tag, item.kind));
        if (item.kind != KIND_ZERO) begin
          error = wrap_half((real'(out_angle) - item.angle_lsb) / ANGLE_SCALE) * ANGLE_SCALE;
          if (abs_real(error) > worst_angle) worst_angle = abs_real(error);
          if (item.mag < SMALL_MAG && abs_real(error) > worst_small) worst_small = abs_real(error);
          result.check(abs_real(error) <= ANGLE_LIMIT_LSB, $sformatf(
                       "angle of (%0d, %0d): %0d, expected %.3f LSB",
                       item.x,
                       item.y,
                       out_angle,
                       item.angle_lsb
                       ));
        end
        if (item.kind == KIND_GRID) begin
          result.check(out_angle == ANGLE_W'(item.grid_angle), $sformatf(
                       "grid angle %0d read %0d", item.grid_angle, out_angle));
        end
        if (longint'(out_mag) != item.spec_mag) spec_mag_errors++;
        if (longint'(out_angle) != item.spec_angle) spec_angle_errors++;
        result.check(longint'(out_mag) == item.spec_mag, $sformatf(
                     "magnitude of (%0d, %0d): %0d, recurrence gives %0d",
                     item.x,
                     item.y,
                     out_mag,
                     item.spec_mag
                     ));
        result.check(longint'(out_angle) == item.spec_angle, $sformatf(
                     "angle of (%0d, %0d): %0d, recurrence gives %0d",
                     item.x,
                     item.y,
                     out_angle,
                     item.spec_angle
                     ));
        error = real'(out_mag) - item.mag;
        if (abs_real(error) > worst_mag) worst_mag = abs_real(error);
        result.check(
            abs_real(error) <= MAG_LIMIT_LSB, $sformatf(
            "magnitude of (%0d, %0d): %0d, expected %.0f", item.x, item.y, out_mag, item.mag));
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    real radii[9];
    int unsigned seed;

    result = new(test_name("freq_cordic"));
    seed = seed_random();
    worst_angle = 0.0;
    worst_small = 0.0;
    worst_mag = 0.0;
    outputs = 0;
    spec_mag_errors = 0;
    spec_angle_errors = 0;
    saturated = 0;
    spec_peak = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every 16-bit angle, off the grid, from full scale down to a few LSB.
    // 71680 and 57344 are prompt magnitudes of 35 and 28 in 2^11 units.
    radii = '{130000000.0, 1000000.0, 71680.0, 57344.0, 40000.0, 3000.0, 300.0, 30.0, 5.0};
    foreach (radii[index]) begin
      for (int step = 0; step < SWEEP_POINTS; step++) begin
        send_polar(radii[index], (real'(step) + 0.37) / ANGLE_SCALE, KIND_ANY, 0);
      end
    end

    // Exact grid angles at a large radius come out exactly
    for (int step = 0; step < SWEEP_POINTS; step++) begin
      send_polar(GRID_RADIUS, real'(step) / ANGLE_SCALE, KIND_GRID, step);
    end

    // Corners of the input range and tiny vectors
    send(-134217728, -134217728, KIND_ANY, 0);
    send(-134217728, 0, KIND_ANY, 0);
    send(0, -134217728, KIND_ANY, 0);
    send(-134217728, 134217727, KIND_ANY, 0);
    send(134217727, 134217727, KIND_ANY, 0);
    send(134217727, -134217728, KIND_ANY, 0);
    send(0, 0, KIND_ANY, 0);
    for (int x = -SMALL_GRID; x <= SMALL_GRID; x++) begin
      for (int y = -SMALL_GRID; y <= SMALL_GRID; y++) begin
        send(x, y, KIND_ANY, 0);
      end
    end

    // Random vectors, log-uniform in magnitude
    for (int count = 0; count < RANDOM_VECTORS; count++) begin
      real radius;
      radius = $pow(2.0, 27.5 * real'($urandom_range(0, 1_000_000)) / 1.0e6);
      send_polar(radius, real'($urandom()) / 4294967296.0, KIND_ANY, 0);
    end

    // Axes, every normalisation shift and negative powers of two, where the
    // leading one of -Y - 1 sits one place below that of Y
    for (int exponent = 0; exponent < ACC_W; exponent++) begin
      longint power;
      power = pow2(exponent);
      send(power, 0, KIND_ANY, 0);
      send(-power, 0, KIND_ANY, 0);
      send(0, power, KIND_ANY, 0);
      send(0, -power, KIND_ANY, 0);
      send(power - 1, -power, KIND_ANY, 0);
      send(-power, -power, KIND_ANY, 0);
      send(-power, power - 1, KIND_ANY, 0);
      send(power - 1, power - 1, KIND_ANY, 0);
      send(power + 1, -power + 1, KIND_ANY, 0);
      send(-(power - 1), power, KIND_ANY, 0);
      send(0, power - 1, KIND_ANY, 0);
      send(0, -(power - 1), KIND_ANY, 0);
    end
    send(IN_TOP, 0, KIND_ANY, 0);
    send(0, IN_TOP, KIND_ANY, 0);
    send(IN_MIN, IN_MIN + 1, KIND_ANY, 0);
    send(IN_TOP, IN_MIN, KIND_ANY, 0);
    send(IN_MIN, IN_TOP, KIND_ANY, 0);
    send(-IN_TOP, -IN_TOP, KIND_ANY, 0);
    send(-1, 0, KIND_ANY, 0);
    send(-1, -1, KIND_ANY, 0);
    send(0, -1, KIND_ANY, 0);

    // Around the saturation edge of 65535.5 x 2^11, on the axes and the
    // diagonal
    for (longint offset = -SATURATION_SPAN; offset <= SATURATION_SPAN; offset++) begin
      send(SATURATION_EDGE + offset, 0, KIND_ANY, 0);
      send(-SATURATION_EDGE + offset, 0, KIND_ANY, 0);
      send(0, SATURATION_EDGE + offset, KIND_ANY, 0);
      send(0, -SATURATION_EDGE + offset, KIND_ANY, 0);
      send(SATURATION_DIAGONAL + offset, SATURATION_DIAGONAL, KIND_ANY, 0);
      send(-SATURATION_DIAGONAL + offset, -SATURATION_DIAGONAL, KIND_ANY, 0);
    end

    // Half-LSB points of the rounded magnitude on the axis
    for (int step = 0; step < ROUNDING_STEPS; step++) begin
      longint base;
      base = longint'(step) * 65536 + 1024;
      for (longint offset = -2; offset <= 2; offset++) begin
        send(base + offset, 0, KIND_ANY, 0);
        send(-base - offset, 3, KIND_ANY, 0);
      end
    end

    // Y of -2^k with X below 2^k, where the normalisation shift is one
    // smaller than that of |Y| and the result can differ by one LSB
    for (int exponent = 1; exponent < ACC_W; exponent++) begin
      longint power;
      longint offset;
      power = pow2(exponent);
      for (int count = 0; count < POWER_VECTORS; count++) begin
        offset = (count < SMALL_GRID) ? longint'(count) : random_signed(exponent - 1) + power / 2;
        offset = floor_mod(offset, power);
        send(offset, -power, KIND_ANY, 0);
        send(-offset - 1, power, KIND_ANY, 0);
      end
    end

    // Uniform 28-bit components
    for (int count = 0; count < UNIFORM_VECTORS; count++) begin
      logic signed [ACC_W-1:0] re;
      logic signed [ACC_W-1:0] im;
      re = ACC_W'($urandom());
      im = ACC_W'($urandom());
      send(longint'(re), longint'(im), KIND_ANY, 0);
    end

    // Components of unrelated sizes, so one of them is far below the other
    for (int count = 0; count < SPLIT_VECTORS; count++) begin
      send(random_signed($urandom_range(0, ACC_W - 1)), random_signed($urandom_range(0, ACC_W - 1)),
           KIND_ANY, 0);
    end

    while (pending.size() != 0) begin
      @(posedge clk);
    end
    repeat (64) @(posedge clk);
    result.check(expected.size() == 0, $sformatf("%0d vectors without output", expected.size()));
    result.check(spec_peak <= SPEC_WORD_LIMIT, $sformatf(
                 "iteration value %0d beyond 2^24", spec_peak));
    result.check(saturated != 0, "no saturated magnitude");
    $display(
        "cordic: %0d vectors, seed %0d, worst angle %.3f LSB (%.3f LSB below magnitude %.0f), worst magnitude %.3f LSB",
        outputs, seed, worst_angle, worst_small, SMALL_MAG, worst_mag);
    $display(
        "cordic: bit-exact recurrence, %0d magnitude and %0d angle mismatches, %0d saturated, largest iteration value %0d",
        spec_mag_errors, spec_angle_errors, saturated, spec_peak);
    result.finish($size(radii) * SWEEP_POINTS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    result.fail("watchdog");
    result.finish(0);
  end

endmodule
