class ppl_test_reg_lanes extends ppl_tb_test;
  localparam int unsigned SettleCycles = 2000;

  function new(ppl_tb_env env);
    super.new("reg_lanes", env);
  endfunction

  task write_strb(logic [LiteAddrWidth-1:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [1:0] resp;
    env.lite.write(addr, data, resp, strb);
    fail_if(resp != RespOkay, $sformatf(
            "write of 0x%08h to 0x%03h with strobes %b answered %0d", data, addr, strb, resp));
  endtask

  task expect_after(logic [LiteAddrWidth-1:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    env.sw.read_reg(addr, value);
    fail_if(value != expected, $sformatf(
            "0x%03h reads 0x%08h after %s, expected 0x%08h", addr, value, what, expected));
  endtask

  // A size write without WSTRB[0] is ignored whatever the other lanes hold, and so it
  // clears no index.
  task size_lanes();
    logic [LiteAddrWidth-1:0] sizes[2] = '{RegDringSize, RegCringSize};
    logic [LiteAddrWidth-1:0] indices[2] = '{RegDringProd, RegCringCons};
    logic [3:0] strobes[4] = '{4'b1110, 4'b0010, 4'b1100, 4'b1000};
    env.lite.write_ok(RegCtrl, 0);
    env.sw.wait_idle();
    foreach (sizes[r]) begin
      env.lite.write_ok(sizes[r], 6);
      env.lite.write_ok(indices[r], 32'h0000_1234);
      foreach (strobes[s]) begin
        string what = $sformatf("a size write of 0x0505_0505 with strobes %b", strobes[s]);
        write_strb(sizes[r], 32'h0505_0505, strobes[s]);
        expect_after(sizes[r], 6, what);
        expect_after(indices[r], 32'h1234, what);
      end
      write_strb(sizes[r], 32'hFFFF_FF05, 4'b0001);
      expect_after(sizes[r], 5, "a size write of 5 with strobes 0001");
      expect_after(indices[r], 0, "a size write of 5 with strobes 0001");
    end
  endtask

  // register view of each byte of the two software indices
  task index_lanes();
    logic [LiteAddrWidth-1:0] indices[2] = '{RegDringProd, RegCringCons};
    env.lite.write_ok(RegCtrl, 0);
    foreach (indices[r]) begin
      env.lite.write_ok(indices[r], 32'h0000_1234);
      write_strb(indices[r], 32'hA5A5_ABCD, 4'b0001);
      expect_after(indices[r], 32'h12CD, "a write of byte 0");
      write_strb(indices[r], 32'hA5A5_5678, 4'b0010);
      expect_after(indices[r], 32'h56CD, "a write of byte 1");
      write_strb(indices[r], 32'hFFFF_0000, 4'b1100);
      expect_after(indices[r], 32'h56CD, "a write of bytes 2 and 3");
      write_strb(indices[r], 32'h0000_0000, 4'b0000);
      expect_after(indices[r], 32'h56CD, "a write without strobes");
      env.lite.write_ok(indices[r], 0);
    end
  endtask

  // Doorbells of one byte. The other lane carries a value that would post far more
  // descriptors, so a lane written without its strobe shows up as extra fetches.
  task doorbell_lanes();
    ppl_tb_job none [$];
    ppl_tb_job jobs [$];
    ppl_tb_job legal[$];
    env.setup_rings(9, 9);
    env.sw.enable();
    for (int unsigned k = 0; k < 3; k++) begin
      ppl_tb_job job = (k == 1) ? env.gen.legal_size(ppl_tb_sizes::make(2, 1), 0) : rejected_copy();
      env.sw.post(job);
      jobs.push_back(job);
    end
    env.sb.posted_limit = env.sw.prod;
    write_strb(RegDringProd, 32'h0000_7F03, 4'b0001);
    env.sw.kicked = env.sw.prod;
    env.cycles(SettleCycles);
    expect_after(RegDringCons, 3, "a doorbell of byte 0 to 3 with 0x7F in byte 1");
    expect_after(RegDringProd, 3, "a doorbell of byte 0 to 3 with 0x7F in byte 1");
    env.sw.run_jobs(none);
    legal.push_back(jobs[1]);
    expect_success(legal);

    for (int unsigned k = 3; k < 259; k++) env.sw.post(rejected_copy());
    env.sb.posted_limit = env.sw.prod;
    write_strb(RegDringProd, 32'h0000_01FF, 4'b0010);
    env.sw.kicked = env.sw.prod;
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    expect_after(RegDringCons, 259, "a doorbell of byte 1 to 0x103 with 0xFF in byte 0");
    expect_after(RegCringProd, 259, "a doorbell of byte 1 to 0x103 with 0xFF in byte 0");
  endtask

  // one byte of CRING_CONS frees a full ring, the other lane would leave it full
  task consumer_lanes();
    ppl_tb_job none[$];
    env.setup_rings(5, 2);
    env.sw.enable();
    env.sw.cons_batch = 1000;
    for (int unsigned k = 0; k < 10; k++) env.sw.post(rejected_copy());
    env.sw.kick();
    for (int unsigned polls = 0; polls < 2000 && env.sw.consumed < 4; polls++) begin
      if (env.sw.new_record()) env.sw.consume(0);
      else env.cycles(1);
    end
    env.cycles(SettleCycles);
    fail_if(env.sb.next_record != 4, $sformatf(
            "%0d records written on a ring of four with CRING_CONS 0", env.sb.next_record));

    env.sb.cring_cons = 4;
    write_strb(RegCringCons, 32'h0000_A504, 4'b0001);
    env.sw.cons_written = 4;
    env.cycles(SettleCycles);
    fail_if(env.sb.next_record != 8, $sformatf(
            "%0d records written after byte 0 of CRING_CONS was written to 4 with 0xA5 in byte 1",
            env.sb.next_record
            ));
    expect_after(RegCringProd, 8, "byte 0 of CRING_CONS written to 4");

    env.sw.cons_batch = 1;
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    expect_after(RegCringProd, 10, "every record was freed");
  endtask

  // a W1C write with no strobe on byte 0 clears nothing
  task status_lanes();
    ppl_tb_job jobs[$];
    ppl_tb_fault fault = env.fault_on(null);
    logic [3:0] strobes[4] = '{4'b0000, 4'b1110, 4'b0010, 4'b1000};
    logic [31:0] value;
    env.setup_rings(3, 2);
    env.sw.enable(1, 1);
    if (!fault.randomize() with {
          target == FaultRecord;
          unit == 1;
        })
      ppl_tb_log::error("randomize() found no record fault");
    env.mem.add_fault(fault);
    for (int unsigned k = 0; k < 3; k++) jobs.push_back(rejected_copy());
    env.sw.run_jobs(jobs);
    env.sw.wait_idle();
    expect_after(RegIrqStatus, 3, "a failed record write");
    expect_after(RegErrStatus, 32'h0001_0001, "a failed record write");

    foreach (strobes[s]) begin
      string what = $sformatf("a W1C write of 0xFFFF_FFFF with strobes %b", strobes[s]);
      write_strb(RegIrqStatus, 32'hFFFF_FFFF, strobes[s]);
      write_strb(RegErrStatus, 32'hFFFF_FFFF, strobes[s]);
      expect_after(RegIrqStatus, 3, what);
      expect_after(RegErrStatus, 32'h0001_0001, what);
      env.cycles(2);
      fail_if(env.vif.irq !== 1'b1, $sformatf("irq_o low after %s", what));
    end
    write_strb(RegIrqStatus, 32'hFFFF_FF02, 4'b0001);
    expect_after(RegIrqStatus, 1, "a W1C write of ERR with strobes 0001");
    write_strb(RegErrStatus, 32'hFFFF_FF01, 4'b0001);
    env.sw.read_reg(RegErrStatus, value);
    fail_if(value[15:0] != 0, $sformatf(
            "ERR_STATUS reads 0x%08h after a W1C write of CPL_WRITE_ERR with strobes 0001", value));
    write_strb(RegIrqStatus, 32'h0000_0001, 4'b0001);
    expect_after(RegIrqStatus, 0, "a W1C write of CPL with strobes 0001");
    env.cycles(2);
    fail_if(env.vif.irq !== 1'b0, "irq_o high with IRQ_STATUS clear");
    env.sw.disable_engine();
  endtask

  task body();
    size_lanes();
    index_lanes();
    doorbell_lanes();
    consumer_lanes();
    status_lanes();
  endtask
endclass
