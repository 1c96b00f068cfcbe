package ppl_tb_pkg;
  import ppl_pkg::*;

  // drives land after the edge, samples are taken at the falling edge
  localparam int unsigned DriveSkew = 2;
  localparam int unsigned ResetAssertSkew = 3;
  localparam int unsigned ResetReleaseSkew = 1;

  // cycles after an R error beat within which a job may still present a new read burst
  localparam longint unsigned LoadStopCycles = 2;

  typedef class ppl_tb_scoreboard;

  `include "ppl_tb_util.svh"

  // The register driver comes ahead of the first randomize() call, which otherwise hides
  // std::mailbox from Verilator.
  `include "ppl_tb_lite.svh"
  `include "ppl_tb_job.svh"
  `include "ppl_tb_predict.svh"
  `include "ppl_tb_mem.svh"
  `include "ppl_tb_scoreboard.svh"
  `include "ppl_tb_sw.svh"
  `include "ppl_tb_gen.svh"
  `include "ppl_tb_env.svh"

endpackage
