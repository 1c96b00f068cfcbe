module ppl_gls_vectors;
  import ppl_ref_pkg::*;

  localparam int unsigned NumJobs = 15;
  localparam int Amplitude = 12000;
  localparam int UnscaledAmplitude = 4000;
  localparam longint unsigned SrcBase = 64'h1000;
  localparam longint unsigned DstBase = 64'h10000;
  localparam longint unsigned JobSpacing = 64'h1000;
  localparam int NoInjection = -1;
  localparam int LoadErrorJob = 3;
  localparam int LoadErrorSample = 29;

  // one octal digit per pass, pass 0 rightmost
  localparam bit [23:0] FixedPassShift = 24'o10;
  localparam bit [3:0] FixedOutShift = 4'd1;

  // Jobs 0 to 7 are 128 points (radices 2, 8, 8) and 60 points (radices 4, 3, 5) in both
  // directions, with a fenced job on span bursts and one on single-beat bursts. Job 3 gets an
  // R error on the single-beat load of sample 29 and job 5 has the illegal size of 64 points.
  // Jobs 8 to 11 are in flight at the reset, and jobs 12 to 14 run after it.
  //
  // Job 13 is a fixed-mode 128-point job that shifts by 1 in pass 1 and at the output, and
  // job 14 an unscaled 24-point job (radices 8, 3) on a smaller amplitude. Both get an offset
  // of -20000 on I, so that the DC bin saturates.
  localparam int JobP2[NumJobs] = '{7, 2, 7, 2, 2, 6, 2, 7, 7, 2, 7, 2, 7, 7, 3};
  localparam int JobP3[NumJobs] = '{0, 1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 0, 0, 1};
  localparam int JobP5[NumJobs] = '{0, 1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 0, 0, 0};
  localparam bit JobInverse[NumJobs] = '{0, 1, 1, 1, 0, 0, 0, 1, 0, 1, 1, 0, 1, 0, 1};
  localparam bit JobFence[NumJobs] = '{0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0};
  localparam int JobMode[NumJobs] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 2};
  localparam int JobOffset[NumJobs] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, -20000, -20000};
  localparam int JobSrcStride[NumJobs] = '{1, 1, 1, 5, 1, 1, 3, 5, 1, 2, 1, 1, 1, 1, 1};
  localparam int JobDstStride[NumJobs] = '{1, 1, 1, 1, 1, 1, 2, 6, 1, 3, 1, 1, 2, 1, 1};
  localparam bit JobRejected[NumJobs] = '{0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  localparam int JobBatch[NumJobs] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2};

  int mismatches = 0;
  longint unsigned random_state = 64'h9e37_79b9_7f4a_7c15;

  // same layout in ppl_pkg and in the Icarus copy
  `define PPL_GLS_FIELD(kind, member) \
  begin \
    ppl_pkg::kind design_value; \
    ppl_gls_pkg::kind mirror_value; \
    design_value = '0; \
    design_value.member = '1; \
    mirror_value = design_value; \
    if ($bits(ppl_pkg::kind) != $bits(ppl_gls_pkg::kind) || !(&mirror_value.member) || \
        $countones(mirror_value) != $bits(design_value.member)) begin \
      $display("ppl_gls_vectors: %s.%s differs from ppl_pkg", `"kind`", `"member`"); \
      mismatches++; \
    end \
  end

  function automatic void check_layout();
    `PPL_GLS_FIELD(lite_req_t, aw.addr)
    `PPL_GLS_FIELD(lite_req_t, aw.prot)
    `PPL_GLS_FIELD(lite_req_t, aw_valid)
    `PPL_GLS_FIELD(lite_req_t, w.data)
    `PPL_GLS_FIELD(lite_req_t, w.strb)
    `PPL_GLS_FIELD(lite_req_t, w_valid)
    `PPL_GLS_FIELD(lite_req_t, b_ready)
    `PPL_GLS_FIELD(lite_req_t, ar.addr)
    `PPL_GLS_FIELD(lite_req_t, ar.prot)
    `PPL_GLS_FIELD(lite_req_t, ar_valid)
    `PPL_GLS_FIELD(lite_req_t, r_ready)

    `PPL_GLS_FIELD(lite_rsp_t, aw_ready)
    `PPL_GLS_FIELD(lite_rsp_t, w_ready)
    `PPL_GLS_FIELD(lite_rsp_t, b_resp)
    `PPL_GLS_FIELD(lite_rsp_t, b_valid)
    `PPL_GLS_FIELD(lite_rsp_t, ar_ready)
    `PPL_GLS_FIELD(lite_rsp_t, r.data)
    `PPL_GLS_FIELD(lite_rsp_t, r.resp)
    `PPL_GLS_FIELD(lite_rsp_t, r_valid)

    `PPL_GLS_FIELD(axi_req_t, aw.id)
    `PPL_GLS_FIELD(axi_req_t, aw.addr)
    `PPL_GLS_FIELD(axi_req_t, aw.len)
    `PPL_GLS_FIELD(axi_req_t, aw.size)
    `PPL_GLS_FIELD(axi_req_t, aw.burst)
    `PPL_GLS_FIELD(axi_req_t, aw.lock)
    `PPL_GLS_FIELD(axi_req_t, aw.cache)
    `PPL_GLS_FIELD(axi_req_t, aw.prot)
    `PPL_GLS_FIELD(axi_req_t, aw.qos)
    `PPL_GLS_FIELD(axi_req_t, aw_valid)
    `PPL_GLS_FIELD(axi_req_t, w.data)
    `PPL_GLS_FIELD(axi_req_t, w.strb)
    `PPL_GLS_FIELD(axi_req_t, w.last)
    `PPL_GLS_FIELD(axi_req_t, w_valid)
    `PPL_GLS_FIELD(axi_req_t, b_ready)
    `PPL_GLS_FIELD(axi_req_t, ar.id)
    `PPL_GLS_FIELD(axi_req_t, ar.addr)
    `PPL_GLS_FIELD(axi_req_t, ar.len)
    `PPL_GLS_FIELD(axi_req_t, ar.size)
    `PPL_GLS_FIELD(axi_req_t, ar.burst)
    `PPL_GLS_FIELD(axi_req_t, ar.lock)
    `PPL_GLS_FIELD(axi_req_t, ar.cache)
    `PPL_GLS_FIELD(axi_req_t, ar.prot)
    `PPL_GLS_FIELD(axi_req_t, ar.qos)
    `PPL_GLS_FIELD(axi_req_t, ar_valid)
    `PPL_GLS_FIELD(axi_req_t, r_ready)

    `PPL_GLS_FIELD(axi_rsp_t, aw_ready)
    `PPL_GLS_FIELD(axi_rsp_t, w_ready)
    `PPL_GLS_FIELD(axi_rsp_t, b.id)
    `PPL_GLS_FIELD(axi_rsp_t, b.resp)
    `PPL_GLS_FIELD(axi_rsp_t, b_valid)
    `PPL_GLS_FIELD(axi_rsp_t, ar_ready)
    `PPL_GLS_FIELD(axi_rsp_t, r.id)
    `PPL_GLS_FIELD(axi_rsp_t, r.data)
    `PPL_GLS_FIELD(axi_rsp_t, r.resp)
    `PPL_GLS_FIELD(axi_rsp_t, r.last)
    `PPL_GLS_FIELD(axi_rsp_t, r_valid)
  endfunction

  // xorshift64*
  function automatic longint unsigned next_random();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic bit [15:0] random_component(int amplitude, int offset);
    return 16'(int'(next_random() % 64'(2 * amplitude + 1)) - amplitude + offset);
  endfunction

  function automatic bit [255:0] job_desc(int index);
    bit [255:0] desc;
    desc = '0;
    desc[3:0] = 4'(JobP2[index]);
    desc[6:4] = 3'(JobP3[index]);
    desc[9:8] = 2'(JobP5[index]);
    desc[12] = JobInverse[index];
    desc[14:13] = 2'(JobMode[index]);
    desc[15] = JobFence[index];
    desc[31:16] = 16'h0100 + 16'(index);
    desc[95:32] = SrcBase + JobSpacing * 64'(index);
    desc[159:96] = DstBase + JobSpacing * 64'(index);
    desc[175:160] = 16'(JobSrcStride[index]);
    desc[191:176] = 16'(JobDstStride[index]);
    if (JobMode[index] == ModeFixed) begin
      desc[215:192] = FixedPassShift;
      desc[219:216] = FixedOutShift;
    end
    return desc;
  endfunction

  // A rejected size still gets spans of its nominal length, which must stay untouched.
  function automatic int unsigned nominal_size(int index);
    return (1 << JobP2[index]) * (3 ** JobP3[index]) * (5 ** JobP5[index]);
  endfunction

  initial begin
    string path;
    int file;
    ppl_ref_model model;
    ppl_ref_result result;
    bit [255:0] desc;
    bit [31:0] samples[];
    int unsigned size;
    int unsigned error;
    int amplitude;
    int load_error;

    check_layout();
    if (mismatches != 0) $fatal(1, "ppl_gls_vectors: %0d port fields differ", mismatches);

    if (!$value$plusargs("OUT=%s", path)) path = "gls_jobs.txt";
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "ppl_gls_vectors: cannot write %s", path);

    model = new();
    $fdisplay(file, "%0d", NumJobs);
    for (int index = 0; index < NumJobs; index++) begin
      desc = job_desc(index);
      size = nominal_size(index);
      amplitude = JobMode[index] == ModeUnscaled ? UnscaledAmplitude : Amplitude;
      if (amplitude + (JobOffset[index] < 0 ? -JobOffset[index] : JobOffset[index]) > 32767)
        $fatal(1, "ppl_gls_vectors: job %0d exceeds the 16-bit input range", index);
      samples = new[size];
      foreach (samples[n]) begin
        samples[n][31:16] = random_component(amplitude, 0);
        samples[n][15:0]  = random_component(amplitude, JobOffset[index]);
      end
      result = model.predict(desc, 1'b0, samples);
      if (4 * size * JobSrcStride[index] > JobSpacing ||
          4 * size * JobDstStride[index] > JobSpacing)
        $fatal(1, "ppl_gls_vectors: job %0d overlaps the next one", index);

      // the record of a load error carries no exponent, peak or saturation count
      error = result.error;
      load_error = index == LoadErrorJob ? LoadErrorSample : NoInjection;
      if (load_error != NoInjection) begin
        if (error != ErrorNone || load_error >= int'(size))
          $fatal(1, "ppl_gls_vectors: job %0d cannot take a load error", index);
        error = ErrorLoad;
        result.exponent = 0;
        result.peak = 0;
        result.sat_count = 0;
      end
      if (JobRejected[index] != (result.error != ErrorNone))
        $fatal(1, "ppl_gls_vectors: job %0d gets check code %0d", index, result.error);
      if (JobMode[index] != ModeDynamic && result.sat_count == 0)
        $fatal(1, "ppl_gls_vectors: job %0d leaves SAT_COUNT at zero", index);

      $fdisplay(file, "%064h %0d %0d %0d %0d %0d %0d %0d", desc, size, result.exponent,
                result.peak, result.sat_count, error, load_error, JobBatch[index]);
      foreach (samples[n]) $fdisplay(file, "%08h", samples[n]);
      if (error == ErrorNone) foreach (result.out[k]) $fdisplay(file, "%08h", result.out[k]);
    end
    $fclose(file);
    $display("ppl_gls_vectors: %0d jobs written to %s", NumJobs, path);
    $finish;
  end

endmodule
