// =============================================================================
// tb_inv_smoke.sv : Inversion unit smoke testbench
// =============================================================================

module tb_inv_smoke;

  import ils_mmse_pkg::*;
  import inv_smoke_ref_pkg::*;

  localparam int unsigned TIMEOUT = 200_000;

  logic     clk = 1'b0;
  logic     rst_n;
  logic     gram_inv_valid;
  logic     inv_gram_ready;
  cf32_t    gram_inv_entry;
  logic     gram_inv_last;
  set_t     gram_inv_set;
  logic     inv_weight_valid;
  logic     weight_inv_ready;
  frow_t    inv_weight_row;
  logic     inv_weight_last;
  inv_set_t inv_weight_set;

  always #1 clk = !clk;

  ils_mmse_inv dut (.*);

  // ===========================================================================
  // Sets
  // ===========================================================================

  typedef struct {
    cplx_t       a[16][16];
    set_t        set;
    inv_result_t expect_result;
  } case_t;

  case_t       cases[$];
  int          sets = 20;
  int          input_gap = 20;
  bit          bad_last = 0;
  longint      spacing = 0;
  int          output_gap = 20;
  int          passed = 0;
  int          failed = 0;
  int          received = 0;
  longint      cycle = 0;
  longint      first_beat[$];
  longint      last_row[$];
  int          failures_seen = 0;
  int          drops_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // round a double in the normal binary32 range to nearest even
  function automatic bit [31:0] to_f32(real value);
    bit [63:0] bits;
    bit [52:0] mant;
    int        exp;
    bit [23:0] kept;
    bit [28:0] rest;
    bits = $realtobits(value);
    if (bits[62:0] == 0) return {bits[63], 31'd0};
    exp  = int'(bits[62:52]) - 1023 + 127;
    mant = {1'b1, bits[51:0]};
    kept = mant[52:29];
    rest = mant[28:0];
    if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) begin
      kept = kept + 1;
      if (kept == 0) begin
        kept = 24'h80_0000;
        exp++;
      end
    end
    return {bits[63], 8'(exp), kept[22:0]};
  endfunction

  function automatic case_t make_case(int index);
    case_t  item;
    int     kind;
    int     k_count;
    longint h_re[64][16];
    longint h_im[64][16];
    bit [31:0] s2;
    int     weak_layer;

    kind = $urandom_range(0, 9);
    k_count = $urandom_range(1, 16);
    weak_layer = -1;
    item.set = '0;
    item.set.desc.seq = 16'(index);
    item.set.desc.tag = 16'($urandom);
    item.set.desc.mode = mode_e'($urandom_range(0, 1));
    item.set.desc.k = 5'(k_count);
    item.set.desc.re_count = 13'($urandom_range(1, 4096));
    item.set.desc.shift = 5'($urandom);
    item.set.slot = 2'($urandom);
    item.set.chan_time = $urandom;
    item.set.status.chan_early = ($urandom_range(0, 9) == 0);
    item.set.status.desc_illegal = ($urandom_range(0, 15) == 0);

    s2 = to_f32(real'($urandom_range(0, 1 << 20)) * real'(1 << $urandom_range(0, 14)));
    if (kind == 1) s2 = 0;
    if (kind == 2) weak_layer = $urandom_range(0, k_count - 1);

    for (int m = 0; m < 64; m++) begin
      for (int k = 0; k < 16; k++) begin
        h_re[m][k] = longint'($signed(16'($urandom)));
        h_im[m][k] = longint'($signed(16'($urandom)));
        if (kind == 3 || k == weak_layer) begin
          h_re[m][k] = 0;
          h_im[m][k] = 0;
        end
        if (kind == 4 && k == 1) begin
          h_re[m][k] = h_re[m][0];
          h_im[m][k] = h_im[m][0];
        end
      end
    end
    if (kind == 3) s2 = (index % 2) ? 0 : s2;

    for (int i = 0; i < 16; i++) begin
      for (int j = i; j < 16; j++) begin
        if (i < k_count && j < k_count) begin
          longint sum_re = 0;
          longint sum_im = 0;
          for (int m = 0; m < 64; m++) begin
            sum_re += h_re[m][i] * h_re[m][j] + h_im[m][i] * h_im[m][j];
            sum_im += h_re[m][i] * h_im[m][j] - h_im[m][i] * h_re[m][j];
          end
          item.a[i][j] = make(to_f32(real'(sum_re)), to_f32(real'(sum_im)));
          if (i == j) item.a[i][j] = make(add(to_f32(real'(sum_re)), s2), 0);
        end else begin
          item.a[i][j] = (i == j) ? make(F_ONE, 0) : 0;
        end
        if (kind == 5) item.a[i][j] = {$urandom, $urandom};
        if (kind == 5 && i == j) item.a[i][j][63:32] = 0;
      end
    end
    if (kind == 5 && $urandom_range(0, 1)) s2 = $urandom;
    if (kind == 6) s2 = 32'h8000_0000;
    if (kind == 7 || kind == 8) begin
      int pivot = $urandom_range(0, 15);
      item.a[pivot][pivot] = make((kind == 7) ? 32'($urandom_range(1, 32'h007F_FFFF))
                                              : (item.a[pivot][pivot][31:0] | 32'h8000_0000), 0);
    end
    item.set.desc.s2 = s2;
    item.expect_result = invert(item.a, s2, item.set.desc.mode == MODE_PRECODE, k_count,
                                item.set.status.desc_illegal);
    return item;
  endfunction

  // ===========================================================================
  // A beats
  // ===========================================================================

  initial begin
    if (!$value$plusargs("sets=%d", sets)) sets = 20;
    if (!$value$plusargs("input_gap=%d", input_gap)) input_gap = 20;
    if (!$value$plusargs("output_gap=%d", output_gap)) output_gap = 20;
    bad_last = $test$plusargs("bad_last");
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 0;
    for (int index = 0; index < sets; index++) begin
      cases.push_back(make_case(index));
    end
    rst_n = 1'b0;
    gram_inv_valid = 1'b0;
    gram_inv_entry = '0;
    gram_inv_last = 1'b0;
    gram_inv_set = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  int send_set = 0;
  int send_beat = 0;

  function automatic cplx_t beat_entry(int index, int beat);
    int count = 0;
    for (int i = 0; i < 16; i++) begin
      for (int j = i; j < 16; j++) begin
        if (count == beat) return cases[index].a[i][j];
        count++;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (gram_inv_valid && inv_gram_ready) begin
        if (send_beat == 0) first_beat.push_back(cycle);
        send_beat = send_beat + 1;
        if (send_beat == 136) begin
          send_beat = 0;
          send_set = send_set + 1;
        end
      end
      if ((!gram_inv_valid || inv_gram_ready) && send_set < sets
          && (send_beat != 0 || cycle >= longint'(send_set) * spacing)
          && (($urandom % 100) >= input_gap)) begin
        gram_inv_valid <= 1'b1;
        gram_inv_entry <= beat_entry(send_set, send_beat);
        gram_inv_last  <= (send_beat == 135) || (bad_last && send_set == 1 && send_beat == 100);
        gram_inv_set   <= cases[send_set].set;
      end else if (gram_inv_valid && inv_gram_ready) begin
        gram_inv_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Rows of B
  // ===========================================================================

  int row = 0;
  bit offered = 0;

  always @(posedge clk) begin
    weight_inv_ready <= rst_n && (($urandom % 100) >= output_gap);
  end

  always @(posedge clk) begin
    if (rst_n && inv_weight_valid && inv_weight_last && !offered) begin
      last_row.push_back(cycle);
      offered = 1;
    end
    if (rst_n && inv_weight_valid && weight_inv_ready) begin
      case_t item;
      inv_set_t want;
      bit ok;
      item = cases[received];
      ok = 1;
      want.set = item.set;
      want.set.status.inv_failed = item.expect_result.failed;
      want.set.status.layer_dropped = item.expect_result.dropped != 0;
      want.dropped = item.expect_result.dropped;
      for (int k = 0; k < 16; k++) want.value[k] = item.expect_result.value[k];
      for (int j = 0; j < 16; j++) begin
        if (inv_weight_row[j] !== item.expect_result.b[row][j]) begin
          if (ok) $display("set %0d row %0d entry %0d: got %h want %h (illegal %b failed %b)",
                           received, row, j, inv_weight_row[j], item.expect_result.b[row][j],
                           item.set.status.desc_illegal, item.expect_result.failed);
          ok = 0;
        end
      end
      if (inv_weight_set !== want) begin
        $display("set %0d row %0d: record got %h want %h", received, row, inv_weight_set, want);
        ok = 0;
      end
      if (inv_weight_last !== (row == 15)) begin
        $display("set %0d row %0d: last %b", received, row, inv_weight_last);
        ok = 0;
      end
      if (row == 15) begin
        if (ok) passed++;
        else failed++;
        if (item.expect_result.failed) failures_seen++;
        if (item.expect_result.dropped != 0) drops_seen++;
        row = 0;
        offered = 0;
        received++;
      end else begin
        if (!ok) failed++;
        row++;
      end
    end
  end

  initial begin
    wait (received == sets || cycle > TIMEOUT);
    repeat (2) @(posedge clk);
    if (received != sets) begin
      $display("timeout after %0d of %0d sets", received, sets);
      failed++;
    end
    begin
      longint worst = 0;
      for (int index = 0; index < last_row.size() && index < first_beat.size(); index++) begin
        if (last_row[index] - first_beat[index] > worst) worst = last_row[index] - first_beat[index];
      end
      $display("sets with inversion failure %0d, with dropped layers %0d", failures_seen,
               drops_seen);
      $display("first A beat to last B row offered: worst %0d cycles", worst);
      if (last_row.size() > 1) begin
        $display("last B rows: first at %0d, last at %0d, %0d cycles per set",
                 last_row[0], last_row[last_row.size()-1],
                 (last_row[last_row.size()-1] - last_row[0]) / (last_row.size() - 1));
      end
    end
    $display("test-mmse-inv-smoke: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin
    if ($test$plusargs("trace")) begin
      repeat (3000) begin
        @(posedge clk);
        $display("%0d v%b r%b row%0d column%0d full%b run%b step%0d wv%b", cycle,
                 gram_inv_valid, inv_gram_ready, dut.abuf_row_q, dut.abuf_column_q,
                 dut.abuf_full_q, dut.seq_run_q,
                 dut.seq_step_q, inv_weight_valid);
      end
    end
  end

endmodule

