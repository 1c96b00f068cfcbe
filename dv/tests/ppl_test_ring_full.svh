class ppl_test_ring_full extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("ring_full", env);
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_job none[$];
    logic [31:0] value;
    env.setup_rings(3, 1);
    env.sw.enable();

    for (int unsigned k = 0; k < 8; k++) begin
      ppl_tb_job job = env.gen.small_legal();
      jobs.push_back(job);
      env.sw.post(job);
    end
    env.sw.kick();

    // both slots filled and nothing freed, so the engine must hold
    for (int unsigned polls = 0; polls < 2000; polls++) begin
      env.sw.read_reg(RegCringProd, value);
      if (value[15:0] == 2) break;
      env.cycles(16);
    end
    env.cycles(4000);
    env.sw.expect_reg(RegCringProd, 2);
    env.sw.read_reg(RegStatus, value);
    fail_if(value[1:0] != 2'b01, $sformatf("STATUS 0x%0h while the completion ring is full", value
            ));
    fail_if(env.sb.next_record != 2, $sformatf(
            "%0d records written into a two-entry ring", env.sb.next_record));

    // then free one entry at a time, slowly
    env.sw.consume_gap = 600;
    env.sw.run_jobs(none);
    env.sw.consume_gap = 0;

    jobs.delete();
    for (int unsigned k = 0; k < 10; k++) jobs.push_back(env.gen.small_legal());
    env.sw.consume_gap = 150;
    env.sw.run_jobs(jobs);
  endtask
endclass
