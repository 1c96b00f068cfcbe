class ppl_test_regs extends ppl_tb_test;
  logic [LiteAddrWidth-1:0] offsets[$] = '{
      RegId,
      RegVersion,
      RegCtrl,
      RegStatus,
      RegDringBaseLo,
      RegDringBaseHi,
      RegDringSize,
      RegDringProd,
      RegDringCons,
      RegCringBaseLo,
      RegCringBaseHi,
      RegCringSize,
      RegCringProd,
      RegCringCons,
      RegIrqStatus,
      RegErrStatus,
      RegErrCount
  };
  logic [31:0] reset_values[$] = '{
      IdValue,
      VersionValue,
      0,
      32'h2,
      0,
      0,
      4,
      0,
      0,
      0,
      0,
      4,
      0,
      0,
      0,
      0,
      0
  };

  function new(ppl_tb_env env);
    super.new("regs", env);
  endfunction

  task expect_all(logic [31:0] values[$]);
    foreach (offsets[k]) env.sw.expect_reg(offsets[k], values[k]);
  endtask

  task expect_resp(logic [LiteAddrWidth-1:0] addr, bit write, logic [1:0] resp,
                   logic [31:0] data = 0);
    logic [ 1:0] seen;
    logic [31:0] value;
    if (write) begin
      env.lite.write(addr, data, seen);
    end else begin
      env.lite.read(addr, value, seen);
      if (resp != RespOkay)
        fail_if(value != 0, $sformatf("read of unmapped 0x%03h returned 0x%08h", addr, value));
    end
    fail_if(seen != resp, $sformatf(
            "%s of 0x%03h answered %0d, expected %0d", write ? "write" : "read", addr, seen, resp));
  endtask

  function bit mapped(logic [LiteAddrWidth-1:0] addr);
    foreach (offsets[k]) if (offsets[k] == addr) return 1;
    return 0;
  endfunction

  task masked_write(logic [LiteAddrWidth-1:0] addr, logic [31:0] data, logic [31:0] expected);
    env.lite.write_ok(addr, data);
    env.sw.expect_reg(addr, expected);
  endtask

  task wait_irq(bit level, string why);
    env.cycles(2);
    fail_if(env.vif.irq !== level, $sformatf("irq_o is %b %s", env.vif.irq, why));
  endtask

  task body();
    logic [31:0] value;
    logic [31:0] status;
    ppl_tb_job jobs[$];
    ppl_tb_job none[$];
    ppl_tb_lite_txn write_txn;
    ppl_tb_lite_txn read_txn;
    logic [LiteAddrWidth-1:0] unmapped[$] = '{
        12'h024,
        12'h028,
        12'h02C,
        12'h044,
        12'h048,
        12'h04C,
        12'h05C,
        12'h060,
        12'h100,
        12'h7FC,
        12'hFFC
    };

    // reset values
    expect_all(reset_values);

    // unmapped offsets
    for (int k = 0; k < 8; k++) begin
      logic [LiteAddrWidth-1:0] addr = 12'(env.rng.range(0, 1023) * 4);
      if (!mapped(addr)) unmapped.push_back(addr);
    end
    foreach (unmapped[k]) begin
      expect_resp(unmapped[k], 0, RespSlvErr);
      expect_resp(unmapped[k], 1, RespSlvErr, 32'hFFFF_FFFF);
    end
    expect_all(reset_values);

    // read-only registers take writes without effect
    foreach (offsets[k]) begin
      if (offsets[k] inside {RegId, RegVersion, RegStatus, RegDringCons, RegCringProd, RegErrCount})
        masked_write(offsets[k], ~reset_values[k], reset_values[k]);
    end
    masked_write(RegIrqStatus, 32'hFFFF_FFFF, 0);
    masked_write(RegErrStatus, 32'hFFFF_FFFF, 0);

    // field widths and reserved bits
    masked_write(RegCtrl, 32'hFFFF_FFFE, 32'h6);
    masked_write(RegCtrl, 0, 0);
    masked_write(RegDringBaseLo, 32'hFFFF_FFFF, 32'hFFFF_FFE0);
    masked_write(RegDringBaseHi, 32'hFFFF_FFFF, 32'hFF);
    masked_write(RegCringBaseLo, 32'hFFFF_FFFF, 32'hFFFF_FFF0);
    masked_write(RegCringBaseHi, 32'hFFFF_FFFF, 32'hFF);
    masked_write(RegDringProd, 32'hFFFF_1234, 32'h1234);
    masked_write(RegCringCons, 32'hFFFF_4321, 32'h4321);
    for (int k = 0; k < 4; k++) begin
      logic [31:0] pattern = 32'(env.rng.next());
      masked_write(RegDringBaseLo, pattern, pattern & 32'hFFFF_FFE0);
      masked_write(RegCringBaseHi, pattern, pattern & 32'hFF);
    end

    // byte strobes
    env.lite.write_ok(RegDringBaseLo, 0);
    begin
      logic [1:0] resp;
      env.lite.write(RegDringBaseLo, 32'h1234_5678, resp, 4'b0101);
      env.sw.expect_reg(RegDringBaseLo, 32'h0034_0060);
      env.lite.write(RegDringBaseLo, 32'hAABB_CCDD, resp, 4'b1010);
      env.sw.expect_reg(RegDringBaseLo, 32'hAA34_CC60);
      env.lite.write(RegDringSize, 32'h0000_0007, resp, 4'b0000);
      env.sw.expect_reg(RegDringSize, 4);
    end

    // LOG2 outside 1 to 12 is ignored and leaves the indices alone
    masked_write(RegDringProd, 7, 7);
    masked_write(RegDringSize, 0, 4);
    masked_write(RegDringSize, 13, 4);
    masked_write(RegDringSize, 15, 4);
    env.sw.expect_reg(RegDringProd, 7);
    masked_write(RegDringSize, 32'hFFFF_FFF5, 5);
    env.sw.expect_reg(RegDringProd, 0);
    masked_write(RegDringSize, 1, 1);
    masked_write(RegDringSize, 12, 12);
    masked_write(RegCringCons, 9, 9);
    masked_write(RegCringSize, 0, 4);
    masked_write(RegCringSize, 14, 4);
    env.sw.expect_reg(RegCringCons, 9);
    masked_write(RegCringSize, 3, 3);
    env.sw.expect_reg(RegCringCons, 0);
    masked_write(RegCringSize, 12, 12);

    // ring setup is locked while ENABLE is set
    masked_write(RegDringBaseLo, 32'h100, 32'h100);
    masked_write(RegDringBaseHi, 0, 0);
    masked_write(RegCringBaseLo, 32'h80, 32'h80);
    masked_write(RegCringBaseHi, 0, 0);
    masked_write(RegCtrl, 1, 1);
    masked_write(RegDringBaseLo, 32'h2000, 32'h100);
    masked_write(RegDringBaseHi, 32'h12, 0);
    masked_write(RegDringSize, 3, 12);
    masked_write(RegCringBaseLo, 32'h40, 32'h80);
    masked_write(RegCringBaseHi, 32'h34, 0);
    masked_write(RegCringSize, 2, 12);
    masked_write(RegCtrl, 0, 0);

    // and while a job is in flight after ENABLE is cleared
    env.setup_rings(2, 2);
    env.sw.post(env.gen.legal(12, 0));
    env.sw.kick();
    env.sw.enable();
    do env.sw.read_reg(RegStatus, status); while (status[0] == 0);
    env.sw.disable_engine();
    env.sw.read_reg(RegStatus, status);
    fail_if(status != 32'h1, $sformatf("STATUS 0x%0h with a job running", status));
    env.lite.write_ok(RegCringBaseLo, 32'h0000_0400);
    env.sw.read_reg(RegStatus, value);
    if (value[1] == 0) env.sw.expect_reg(RegCringBaseLo, 32'(env.cring_base) & 32'hFFFF_FFF0);
    else ppl_tb_log::error("the job ended before the locked write could be checked");
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    env.sw.expect_reg(RegStatus, 32'h2);

    // interrupt status and enables
    env.setup_rings(2, 2);
    env.lite.write_ok(RegIrqStatus, 3);
    env.sw.enable(0, 0);
    jobs.push_back(env.gen.legal(7, 1));
    env.sw.run_jobs(jobs);
    env.sw.expect_reg(RegIrqStatus, 1);
    wait_irq(0, "with CPL set and IRQ_CPL_EN clear");
    env.sw.enable(0, 1);
    wait_irq(0, "with only IRQ_ERR_EN set");
    env.sw.enable(1, 0);
    wait_irq(1, "with CPL and IRQ_CPL_EN set");
    env.lite.write_ok(RegIrqStatus, 0);
    wait_irq(1, "after writing zero to IRQ_STATUS");
    env.lite.write_ok(RegIrqStatus, 2);
    wait_irq(1, "after clearing ERR only");
    env.lite.write_ok(RegIrqStatus, 1);
    wait_irq(0, "after clearing CPL");
    env.sw.expect_reg(RegIrqStatus, 0);

    // a read accepted with a write to the same register sees the old value
    env.sw.enable(0, 0);
    write_txn = new();
    write_txn.write = 1;
    write_txn.addr = RegCtrl;
    write_txn.data = 32'h7;
    write_txn.eager = 1;
    read_txn = new();
    read_txn.addr = RegCtrl;
    read_txn.eager = 1;
    env.lite.post(write_txn);
    env.lite.post(read_txn);
    while (!write_txn.done || !read_txn.done) env.cycles(1);
    fail_if(write_txn.accept_cycle != read_txn.accept_cycle,
            "same-cycle read and write were not accepted together");
    fail_if(read_txn.rdata != 32'h1, $sformatf(
            "CTRL read with its write returned 0x%0h", read_txn.rdata));
    env.sw.expect_reg(RegCtrl, 32'h7);
    env.sw.disable_engine();

    // both channels in the first cycle after reset
    env.assert_reset();
    write_txn = new();
    write_txn.write = 1;
    write_txn.addr = RegCtrl;
    write_txn.data = 32'h6;
    write_txn.eager = 1;
    read_txn = new();
    read_txn.addr = RegVersion;
    read_txn.eager = 1;
    env.lite.post(write_txn);
    env.lite.post(read_txn);
    env.cycles(3);
    env.release_reset();
    while (!write_txn.done || !read_txn.done) env.cycles(1);
    fail_if(
        write_txn.accept_cycle != env.release_cycle || read_txn.accept_cycle != env.release_cycle,
        "accesses offered at reset release were not accepted in the first cycle");
    fail_if(read_txn.rdata != VersionValue, "VERSION wrong in the first cycle after reset");
    env.sw.expect_reg(RegCtrl, 32'h6);
    env.lite.write_ok(RegCtrl, 0);
    expect_all(reset_values);
  endtask
endclass
