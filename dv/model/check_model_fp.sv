// =============================================================================
// check_model_fp.sv : Model arithmetic against reference vectors
// =============================================================================

module check_model_fp;

  import ils_model_pkg::*;

  // ===========================================================================
  // Vector kinds, as written by gen_model_vectors.py
  // ===========================================================================

  localparam int KIND_F32_FMA = 0;
  localparam int KIND_F16_FMA = 1;
  localparam int KIND_F32_ADD = 2;
  localparam int KIND_F16_ADD = 3;
  localparam int KIND_Q2F32 = 4;
  localparam int KIND_Q2F16 = 5;
  localparam int KIND_F32_TO_Q = 6;
  localparam int KIND_F16_TO_Q = 7;
  localparam int KIND_F32_RCP = 8;
  localparam int KIND_F16_RCP = 9;
  localparam int KIND_F32_RSQ = 10;
  localparam int KIND_F16_RSQ = 11;
  localparam int KINDS = 12;

  localparam int REPORT_LIMIT = 20;

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // One vector
  // ===========================================================================

  function automatic void run_vector(int kind, bit [31:0] a, bit [31:0] b, bit [31:0] c,
                                     bit [31:0] expected, bit [4:0] expected_flags);
    bit [31:0] result;
    bit [ 4:0] flags;

    case (kind)
      KIND_F32_FMA:  result = f32_fma(a, b, c, flags);
      KIND_F16_FMA:  result = 32'(f16_fma(a[15:0], b[15:0], c[15:0], flags));
      KIND_F32_ADD:  result = f32_add(a, b, flags);
      KIND_F16_ADD:  result = 32'(f16_add(a[15:0], b[15:0], flags));
      KIND_Q2F32:    result = q15_to_fp(1'b0, a[15:0], flags);
      KIND_Q2F16:    result = q15_to_fp(1'b1, a[15:0], flags);
      KIND_F32_TO_Q: result = 32'(fp_to_q15(1'b0, a, flags));
      KIND_F16_TO_Q: result = 32'(fp_to_q15(1'b1, a, flags));
      KIND_F32_RCP:  result = fp_sfu(1'b0, 1'b0, a, flags);
      KIND_F16_RCP:  result = fp_sfu(1'b1, 1'b0, a, flags);
      KIND_F32_RSQ:  result = fp_sfu(1'b0, 1'b1, a, flags);
      KIND_F16_RSQ:  result = fp_sfu(1'b1, 1'b1, a, flags);
      default: begin
        check(1'b0, $sformatf("unknown vector kind %0d", kind));
        return;
      end
    endcase
    check(result == expected && flags == expected_flags, $sformatf(
          "kind %0d a %h b %h c %h: got %h flags %b, expected %h flags %b",
          kind,
          a,
          b,
          c,
          result,
          flags,
          expected,
          expected_flags
          ));
  endfunction

  // ===========================================================================
  // Seed tables against their published checks
  // ===========================================================================

  function automatic void check_tables();
    longint      sum_c0 = 0;
    longint      sum_c1 = 0;
    int unsigned c0         [3][128];
    int unsigned c1         [3][128];
    for (int seed = 0; seed < 3; seed++) begin
      for (int j = 0; j < 128; j++) begin
        sfu_seed(seed, j, c0[seed][j], c1[seed][j]);
        sum_c0 += longint'(c0[seed][j]);
        sum_c1 += longint'(c1[seed][j]);
      end
    end
    check(sum_c0 == 283369683 && sum_c1 == 4194303, $sformatf(
          "seed table sums %0d %0d", sum_c0, sum_c1));
    check(c0[0][0] == 1048568 && c1[0][0] == 32514 && c0[0][127] == 526343 && c1[0][127] == 8224,
          "seed table T0 ends");
    check(c0[1][0] == 1048573 && c1[1][0] == 16289 && c0[1][127] == 742907 && c1[1][127] == 5810,
          "seed table T1 ends");
    check(c0[2][0] == 741453 && c1[2][0] == 11518 && c0[2][127] == 525315 && c1[2][127] == 4108,
          "seed table T2 ends");
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string path;
    int    fd;
    int    fields;
    int    kind;
    bit [31:0] a, b, c, expected;
    bit          [4:0] expected_flags;
    int unsigned       per_kind       [KINDS];

    passed = 0;
    failed = 0;
    check_tables();

    if (!$value$plusargs("vectors=%s", path)) begin
      check(1'b0, "no +vectors file given");
    end else begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        check(1'b0, $sformatf("cannot open %s", path));
      end else begin
        while (!$feof(
          fd
        )) begin
          fields = $fscanf(fd, "%h %h %h %h %h %h\n", kind, a, b, c, expected, expected_flags);
          if (fields == 6) begin
            if (kind >= 0 && kind < KINDS) per_kind[kind]++;
            run_vector(kind, a, b, c, expected, expected_flags);
          end else if (fields > 0) begin
            check(1'b0, "unparsed vector line");
            break;
          end
        end
        $fclose(fd);
      end
    end

    // A kind without vectors means the generator and this check disagree
    for (int k = 0; k < KINDS; k++) check(per_kind[k] > 0, $sformatf("no vectors of kind %0d", k));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
