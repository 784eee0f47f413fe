// ============================================================================
// trv_tb_tests_rate.svh : read rate under page alternating traffic
// ============================================================================

typedef class trv_tests;

class trv_tests_rate extends trv_tests_rd;
  function new(trv_env env_handle);
    super.new(env_handle);
  endfunction

  static function int budget_of(string name);
    case (name)
      "r5_stuck_after_fast_alt":        return 200000;
      "r6_unaligned_mps512_alt":        return 150000;
      "r6_unaligned_mps512_spread":     return 150000;
      "r6_unaligned_mps512_spread_ooo": return 150000;
      "r13_unaligned_mix_alt":          return 150000;
      "r13_unaligned_mix_spread":       return 150000;
      "r13_unaligned_mix_spread_ooo":   return 150000;
      default:                          return 0;
    endcase
  endfunction

  static task dispatch(trv_env env_handle, string name, output bit handled);
    trv_tests_rate tests;
    tests = new(env_handle);
    tests.run(name, handled);
  endtask

  // Every read of a measured port goes to the other master than the read
  // before it, at a random DW offset in its page, or for the spread tests
  // 4 to 60 bytes into one of its first seven 512-byte blocks. Port 0 of the
  // stuck test keeps its reads on m_axi0, because it must pass its share there.
  // The _ooo spread tests return ready reads of each master in random order.
  task run(string name, output bit handled);
    trv_tests top_tests;
    bit any_order;
    handled = 1;
    any_order = name == "r6_unaligned_mps512_spread_ooo" || name == "r13_unaligned_mix_spread_ooo";
    foreach (env.mem[m]) env.mem[m].r_any_order = any_order;
    case (name)
      "r5_stuck_after_fast_alt":        r5_stuck_after_fast(name, PAGE_ALTERNATE);
      "r6_unaligned_mps512_alt":        r6_unaligned_mps512(name, PAGE_ALTERNATE);
      "r6_unaligned_mps512_spread",
      "r6_unaligned_mps512_spread_ooo": r6_unaligned_mps512(name, PAGE_SPREAD);
      "r13_unaligned_mix_alt": begin
        top_tests = new(env);
        top_tests.r13_unaligned_mix(name, PAGE_ALTERNATE);
      end
      "r13_unaligned_mix_spread", "r13_unaligned_mix_spread_ooo": begin
        top_tests = new(env);
        top_tests.r13_unaligned_mix(name, PAGE_SPREAD);
      end
      default: handled = 0;
    endcase

    // Reads sent ahead of one ready earlier
    if (any_order)
      foreach (env.mem[m]) begin
        figure($sformatf("%s.r_reordered_m%0d", name, m),
               100.0 * real'(env.mem[m].r_reordered) / real'(env.mem[m].ar_count), "percent",
               "(no target, reads sent ahead of one ready earlier)");
        tb_check(env.mem[m].r_reordered > 0, $sformatf("%s: m_axi%0d sent every read in AR order", name, m));
      end
  endtask
endclass
