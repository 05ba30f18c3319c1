// Floating-point library testbench

module tb_pnp_fp;
  import pnp_fp_pkg::*;

  localparam int unsigned SHAPES = 4;
  localparam int unsigned WATCHDOG = 50_000_000;

  logic clk = 1'b0;
  logic enable;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] sum;
  logic [31:0] product;
  logic [31:0] split_sum;

  logic norm_sign[SHAPES];
  logic [63:0] norm_mag[SHAPES];
  logic signed [15:0] norm_exp[SHAPES];
  logic [31:0] norm_out[SHAPES];

  int errors = 0;
  int checked_pairs = 0;
  int checked_products = 0;
  int checked_split = 0;
  int checked_norms = 0;
  int checked_halves = 0;
  int checked_widened = 0;
  int cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("ERROR: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  pnp_fp_add u_add (
      .i_clk(clk),
      .i_en (enable),
      .i_a  (a),
      .i_b  (b),
      .o_sum(sum)
  );

  pnp_fp_add #(
      .SPLIT_ROUND(1'b1)
  ) u_add_split (
      .i_clk(clk),
      .i_en (enable),
      .i_a  (a),
      .i_b  (b),
      .o_sum(split_sum)
  );

  pnp_fp_mul u_mul (
      .i_clk (clk),
      .i_en  (enable),
      .i_a   (a),
      .i_b   (b),
      .o_prod(product)
  );

  pnp_fp_norm #(
      .W (56),
      .EW(10)
  ) u_norm_56 (
      .i_sign(norm_sign[0]),
      .i_mag (norm_mag[0][55:0]),
      .i_exp (norm_exp[0][9:0]),
      .o_fp32(norm_out[0])
  );

  pnp_fp_norm #(
      .W (28),
      .EW(10)
  ) u_norm_28 (
      .i_sign(norm_sign[1]),
      .i_mag (norm_mag[1][27:0]),
      .i_exp (norm_exp[1][9:0]),
      .o_fp32(norm_out[1])
  );

  pnp_fp_norm #(
      .W (16),
      .EW(8)
  ) u_norm_16 (
      .i_sign(norm_sign[2]),
      .i_mag (norm_mag[2][15:0]),
      .i_exp (norm_exp[2][7:0]),
      .o_fp32(norm_out[2])
  );

  pnp_fp_norm #(
      .W (64),
      .EW(12)
  ) u_norm_64 (
      .i_sign(norm_sign[3]),
      .i_mag (norm_mag[3]),
      .i_exp (norm_exp[3][11:0]),
      .o_fp32(norm_out[3])
  );

  // Compare a result; every NaN matches every NaN
  function automatic logic same(input logic [31:0] got, input logic [31:0] want);
    if (fp32_is_nan(want)) return fp32_is_nan(got);
    return got === want;
  endfunction

  initial begin
    string vector_dir;
    string path;
    string command;
    int handle;
    int pairs;
    int norms;
    int enable_pct;
    int seed;
    int status;
    logic [31:0] want_sum[$];
    logic [31:0] want_product[$];
    logic [31:0] want_split[$];
    logic [31:0] vec_a;
    logic [31:0] vec_b;
    logic [31:0] vec_sum;
    logic [31:0] vec_product;
    logic [15:0] vec_half;
    logic [15:0] got_half;
    int done;
    int done_products;
    int done_split;
    int issued;
    logic [31:0] held_sum;
    logic [31:0] held_product;
    logic [31:0] held_split;

    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = "/tmp";
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 1000000;
    if (!$value$plusargs("norms=%d", norms)) norms = 200000;
    if (!$value$plusargs("enable_pct=%d", enable_pct)) enable_pct = 80;
    seed = int'($urandom() & 32'h7FFFFFFF);

    // Write the vectors with the reference
    path = $sformatf("%s/pnp_fp_vectors_%0d.txt", vector_dir, seed);
    command = $sformatf(
        "python3 dv/fp/fp_vectors.py --seed %0d --pairs %0d --norms %0d --out %s",
        seed,
        pairs,
        norms,
        path
    );
    $display("tb_pnp_fp: %s", command);
    status = $system(command);
    if (status != 0) $fatal(1, "vector generator exited with %0d", status);
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    status = $fscanf(handle, "%d %d\n", pairs, norms);
    if (status != 2) $fatal(1, "bad vector header");

    // Add and multiply through the pipelines, with the enable held low at random
    enable = 1'b0;
    a = '0;
    b = '0;
    done = 0;
    done_products = 0;
    done_split = 0;
    issued = 0;
    while (done < pairs || done_products < pairs || done_split < pairs) begin
      @(negedge clk);
      enable = ($urandom_range(99) < enable_pct) || issued >= pairs;
      if (enable && issued < pairs) begin
        status = $fscanf(handle, "%h %h %h %h %h\n", vec_a, vec_b, vec_sum, vec_product, vec_half);
        if (status != 5) $fatal(1, "bad pair line %0d", issued);

        // Narrow the first operand to FP16; NaN must come out as the canonical one
        got_half = fp32_to_fp16(vec_a);
        if ((vec_half[14:10] == 5'h1F && vec_half[9:0] != '0) ? got_half !== FP16_QNAN : got_half !== vec_half) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR: fp32_to_fp16(%08x) gave %04x expected %04x", vec_a, got_half, vec_half
            );
        end
        checked_halves++;
        a = vec_a;
        b = vec_b;
        want_sum.push_back(vec_sum);
        want_product.push_back(vec_product);
        want_split.push_back(vec_sum);
        issued++;
      end else if (enable) begin
        a = $urandom();
        b = $urandom();
        want_sum.push_back('x);
        want_product.push_back('x);
        want_split.push_back('x);
      end else begin
        a = $urandom();
        b = $urandom();
      end
      held_sum = sum;
      held_product = product;
      held_split = split_sum;
      @(posedge clk);
      #1;

      // A low enable holds every stage
      if (!enable && (sum !== held_sum || product !== held_product || split_sum !== held_split)) begin
        errors++;
        if (errors < 20) $display("ERROR: results moved with the enable low");
      end
      // Each pipeline answers after its own latency
      if (enable && want_sum.size() >= FP_ADD_LAT) begin
        vec_a = want_sum.pop_front();
        if (done < pairs) begin
          if (!same(sum, vec_a)) begin
            errors++;
            if (errors < 20) $display("ERROR: pair %0d sum %08x expected %08x", done, sum, vec_a);
          end
          checked_pairs++;
        end
        done++;
        if (done % 200000 == 0) $display("tb_pnp_fp: %0d pairs checked, %0d errors", done, errors);
      end
      if (enable && want_product.size() >= FP_MUL_LAT) begin
        vec_b = want_product.pop_front();
        if (done_products < pairs) begin
          if (!same(product, vec_b)) begin
            errors++;
            if (errors < 20)
              $display("ERROR: pair %0d product %08x expected %08x", done_products, product, vec_b);
          end
          checked_products++;
        end
        done_products++;
      end
      if (enable && want_split.size() >= FP_ADD_SPLIT_LAT) begin
        vec_b = want_split.pop_front();
        if (done_split < pairs) begin
          if (!same(split_sum, vec_b)) begin
            errors++;
            if (errors < 20)
              $display(
                  "ERROR: pair %0d two-stage sum %08x expected %08x", done_split, split_sum, vec_b
              );
          end
          checked_split++;
        end
        done_split++;
      end
    end

    // Normalize cases, one instance at a time
    for (int index = 0; index < norms; index++) begin
      int shape;
      logic sign;
      logic [63:0] mag;
      int exponent;
      logic [31:0] want;
      status = $fscanf(handle, "%d %d %h %d %h\n", shape, sign, mag, exponent, want);
      if (status != 5 || shape >= SHAPES) $fatal(1, "bad normalize line %0d", index);
      norm_sign[shape] = sign;
      norm_mag[shape]  = mag;
      norm_exp[shape]  = 16'(exponent);
      #1;
      if (norm_out[shape] !== want) begin
        errors++;
        if (errors < 20) begin
          $display(
              "ERROR: normalize %0d shape %0d sign %0d mag %016x exp %0d gave %08x expected %08x",
              index, shape, sign, mag, exponent, norm_out[shape], want);
        end
      end
      checked_norms++;
    end
    // Widen every FP16 value to FP32
    for (int value = 0; value < 65536; value++) begin
      logic [31:0] want;
      logic [31:0] got;
      status = $fscanf(handle, "%h\n", want);
      if (status != 1) $fatal(1, "bad widening line %0d", value);
      got = fp16_to_fp32(16'(value));
      if (!same(got, want) || (fp32_is_nan(want) && got !== FP32_QNAN)) begin
        errors++;
        if (errors < 20)
          $display("ERROR: fp16_to_fp32(%04x) gave %08x expected %08x", value, got, want);
      end
      checked_widened++;
    end
    $fclose(handle);
    void'($system($sformatf("rm -f %s", path)));

    $display(
        "tb_pnp_fp: %0d sums, %0d two-stage sums, %0d products, %0d normalize cases, %0d narrowings and %0d widenings checked, %0d errors",
        checked_pairs, checked_split, checked_products, checked_norms, checked_halves,
        checked_widened, errors);
    if (errors == 0 && checked_pairs == pairs && checked_split == pairs && checked_products == pairs && checked_norms == norms && checked_widened == 65536 && pairs > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
