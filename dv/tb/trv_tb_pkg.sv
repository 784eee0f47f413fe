// ============================================================================
// trv_tb_pkg.sv : testbench classes
// ============================================================================

`timescale 1ps / 1ps
`include "trv_defs.vh"

package trv_tb_pkg;
  `include "trv_tb_cfg.svh"
  `include "trv_tb_tlp.svh"
  `include "trv_tb_dll.svh"
  `include "trv_tb_mem.svh"
  `include "trv_tb_cpu.svh"
  `include "trv_tb_model.svh"
  `include "trv_tb_sb.svh"
  `include "trv_tb_env.svh"
  `include "trv_tb_tests_ord.svh"
  `include "trv_tb_tests_out.svh"
  `include "trv_tb_tests_ctn.svh"
  `include "trv_tb_tests_rand.svh"
  `include "trv_tb_tests_dr.svh"
  `include "trv_tb_tests_rd.svh"
  `include "trv_tb_tests_rd2.svh"
  `include "trv_tb_tests_mut.svh"
  `include "trv_tb_tests_cov.svh"
  `include "trv_tb_tests_ctn2.svh"
  `include "trv_tb_tests_cr.svh"
  `include "trv_tb_tests_ctn3.svh"
  `include "trv_tb_tests_share.svh"
  `include "trv_tb_tests_probe.svh"
  `include "trv_tb_tests_hung.svh"
  `include "trv_tb_tests_hung2.svh"
  `include "trv_tb_tests_hung3.svh"
  `include "trv_tb_tests_ctn4.svh"
  `include "trv_tb_tests_side.svh"
  `include "trv_tb_tests_rx.svh"
  `include "trv_tb_tests_tx.svh"
  `include "trv_tb_tests_rate.svh"
  `include "trv_tb_tests.svh"
endpackage
