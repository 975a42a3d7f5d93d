// =============================================================================
// ils_mmse_tb_pkg.sv : Classes and tests of the MMSE top-level testbench
// =============================================================================

package ils_mmse_tb_pkg;

  import ils_mmse_pkg::*;

  `include "ils_mmse_tb_util.svh"
  `include "ils_mmse_tb_axil.svh"
  `include "ils_mmse_tb_stream.svh"
  `include "ils_mmse_tb_set.svh"
  `include "ils_mmse_tb_scoreboard.svh"
  `include "ils_mmse_tb_env.svh"
  `include "ils_mmse_tb_test.svh"
  `include "ils_mmse_tb_tests.svh"
  `include "ils_mmse_tb_control.svh"
  `include "ils_mmse_tb_perf.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================

  function automatic ils_mmse_tb_test make_test(string name, bit [63:0] seed, ils_mmse_tb_env env);
    case (name)
      "random": begin
        test_random test = new(name, seed, env);
        return test;
      end
      "desc_illegal": begin
        test_desc_illegal test = new(name, seed, env);
        return test;
      end
      "chan_tlast": begin
        test_chan_tlast test = new(name, seed, env);
        return test;
      end
      "sample_tlast": begin
        test_sample_tlast test = new(name, seed, env);
        return test;
      end
      "sample_seq": begin
        test_sample_seq test = new(name, seed, env);
        return test;
      end
      "inv_fail": begin
        test_inv_fail test = new(name, seed, env);
        return test;
      end
      "weak_layer": begin
        test_weak_layer test = new(name, seed, env);
        return test;
      end
      "saturation": begin
        test_saturation test = new(name, seed, env);
        return test;
      end
      "disable": begin
        test_disable test = new(name, seed, env);
        return test;
      end
      "reset_traffic": begin
        test_reset_traffic test = new(name, seed, env);
        return test;
      end
      "first_cycle": begin
        test_first_cycle test = new(name, seed, env);
        return test;
      end
      "m1_precode": begin
        test_m1_precode test = new(name, seed, env);
        return test;
      end
      "out_held": begin
        test_out_held test = new(name, seed, env);
        return test;
      end
      "m5_extremes": begin
        test_m5_extremes test = new(name, seed, env);
        return test;
      end
      "registers": begin
        test_registers test = new(name, seed, env);
        return test;
      end
      "perf_slot": begin
        test_perf_slot test = new(name, seed, env);
        return test;
      end
      "perf_b2b": begin
        test_perf_b2b test = new(name, seed, env);
        return test;
      end
      "perf_latency": begin
        test_perf_latency test = new(name, seed, env);
        return test;
      end
      "accuracy": begin
        test_accuracy test = new(name, seed, env);
        return test;
      end
      "long_sets": begin
        test_long_sets test = new(name, seed, env);
        return test;
      end
      default: return null;
    endcase
  endfunction

  task automatic run_test(string name, bit [63:0] seed, ils_mmse_tb_env env);
    ils_mmse_tb_test test;
    ils_mmse_tb_log::clear();
    test = make_test(name, seed, env);
    if (test == null) begin
      $display("FAIL %s seed %0d: no such test", name, seed);
      return;
    end
    env.start_processes();
    test.run();
    $display(
      "SUMMARY %s seed %0d: %0d sets, %0d records, %0d output beats, %0d cycles, %0d data errors",
      name, seed, env.sets.size(), env.scoreboard.records, env.scoreboard.out_beats, env.cycle,
      ils_mmse_tb_log::data_errors);
    if (ils_mmse_tb_log::errors == 0) $display("PASS %s seed %0d", name, seed);
    else
      $display(
        "FAIL %s seed %0d: %0d errors, first: %s",
        name,
        seed,
        ils_mmse_tb_log::errors,
        ils_mmse_tb_log::first_error
      );
  endtask

endpackage
