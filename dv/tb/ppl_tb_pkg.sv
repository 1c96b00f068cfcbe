package ppl_tb_pkg;
  import ppl_pkg::*;

  // drives land after the edge, samples are taken at the falling edge
  localparam int unsigned DriveSkew = 2;
  localparam int unsigned ResetAssertSkew = 3;
  localparam int unsigned ResetReleaseSkew = 1;

  // cycles an engine may take to stop reading after an R error of its load
  localparam longint unsigned LoadStopGrace = 16;

  typedef class ppl_tb_scoreboard;

  `include "ppl_tb_util.svh"
  `include "ppl_tb_job.svh"
  `include "ppl_tb_predict.svh"
  `include "ppl_tb_mem.svh"
  `include "ppl_tb_scoreboard.svh"
  `include "ppl_tb_lite.svh"
  `include "ppl_tb_sw.svh"
  `include "ppl_tb_gen.svh"
  `include "ppl_tb_env.svh"

endpackage
