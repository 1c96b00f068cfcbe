class ppl_test_conjugate extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("conjugate", env);
  endfunction

  task body();
    ppl_tb_job jobs[$];
    env.setup_rings(4, 4);
    env.sw.enable();
    for (int unsigned p2 = 7; p2 <= 12; p2++)
      jobs.push_back(env.gen.legal(p2, 1, "conjugate_pair"));
    jobs.push_back(env.gen.legal(9, 1, "conjugate_single"));
    for (int unsigned p2 = 7; p2 <= 12; p2++)
      jobs.push_back(env.gen.legal(p2, 0, "conjugate_pair"));
    env.sw.run_jobs(jobs, 2);

    // the output negation of Q must not clamp on these inputs
    foreach (jobs[k]) begin
      env.sb.prediction(jobs[k]);
      fail_if(jobs[k].sat_count != 0, $sformatf(
              "%s: reference predicts SAT_COUNT %0d", jobs[k].describe(), jobs[k].sat_count));
    end
  endtask
endclass
