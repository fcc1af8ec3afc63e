// ============================================================================
// tb_cordic.sv
// CORDIC angle and magnitude against double precision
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
    real   angle_lsb;
    real   mag;
    int    grid_angle;
    kind_e kind;
    longint x;
    longint y;
  } expect_t;

  TestResult result;
  expect_t   expected    [$];
  real       worst_angle;
  real       worst_small;
  real       worst_mag;
  int        outputs;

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
    expect_t item;
    vector_t vector;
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

    while (pending.size() != 0) begin
      @(posedge clk);
    end
    repeat (64) @(posedge clk);
    result.check(expected.size() == 0, $sformatf("%0d vectors without output", expected.size()));
    $display(
        "cordic: %0d vectors, seed %0d, worst angle %.3f LSB (%.3f LSB below magnitude %.0f), worst magnitude %.3f LSB",
        outputs, seed, worst_angle, worst_small, SMALL_MAG, worst_mag);
    result.finish($size(radii) * SWEEP_POINTS);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    result.fail("watchdog");
    result.finish(0);
  end

endmodule
