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
      "r5_stuck_after_fast_alt":    return 200000;
      "r6_unaligned_mps512_alt":    return 150000;
      "r6_unaligned_mps512_spread": return 150000;
      "r13_unaligned_mix_alt":      return 150000;
      "r13_unaligned_mix_spread":   return 150000;
      default:                      return 0;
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
  task run(string name, output bit handled);
    trv_tests top_tests;
    handled = 1;
    case (name)
      "r5_stuck_after_fast_alt":    r5_stuck_after_fast(name, PAGE_ALTERNATE);
      "r6_unaligned_mps512_alt":    r6_unaligned_mps512(name, PAGE_ALTERNATE);
      "r6_unaligned_mps512_spread": r6_unaligned_mps512(name, PAGE_SPREAD);
      "r13_unaligned_mix_alt": begin
        top_tests = new(env);
        top_tests.r13_unaligned_mix(name, PAGE_ALTERNATE);
      end
      "r13_unaligned_mix_spread": begin
        top_tests = new(env);
        top_tests.r13_unaligned_mix(name, PAGE_SPREAD);
      end
      default: handled = 0;
    endcase
  endtask
endclass
