module ppl_gls_vectors;
  import ppl_ref_pkg::*;

  localparam int unsigned NumJobs = 13;
  localparam int Amplitude = 12000;
  localparam longint unsigned SrcBase = 64'h1000;
  localparam longint unsigned DstBase = 64'h10000;
  localparam longint unsigned JobSpacing = 64'h1000;
  localparam int NoInjection = -1;

  // Jobs 0 to 7 are 128 points (radices 2, 8, 8) and 60 points (radices 4, 3, 5) in both
  // directions, with a fenced job on span bursts and one on single-beat bursts. Job 3 gets an
  // R error on the single-beat load of sample 29 and job 5 has the illegal size of 64 points.
  // Jobs 8 to 11 are in flight at the reset, and job 12 runs after it.
  localparam int JobP2[NumJobs] = '{7, 2, 7, 2, 2, 6, 2, 7, 7, 2, 7, 2, 7};
  localparam int JobP3[NumJobs] = '{0, 1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 0};
  localparam int JobP5[NumJobs] = '{0, 1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 0};
  localparam bit JobInverse[NumJobs] = '{
      1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1
  };
  localparam bit JobFence[NumJobs] = '{
      1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0
  };
  localparam int JobSrcStride[NumJobs] = '{1, 1, 1, 5, 1, 1, 3, 5, 1, 2, 1, 1, 1};
  localparam int JobDstStride[NumJobs] = '{1, 1, 1, 1, 1, 1, 2, 6, 1, 3, 1, 1, 2};
  localparam int JobLoadError[NumJobs] = '{-1, -1, -1, 29, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  localparam bit JobRejected[NumJobs] = '{
      1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0
  };
  localparam int JobBatch[NumJobs] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2};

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

  function automatic bit [15:0] random_component();
    return 16'(int'(next_random() % 64'(2 * Amplitude + 1)) - Amplitude);
  endfunction

  function automatic bit [255:0] job_desc(int index);
    bit [255:0] desc;
    desc = '0;
    desc[3:0] = 4'(JobP2[index]);
    desc[6:4] = 3'(JobP3[index]);
    desc[9:8] = 2'(JobP5[index]);
    desc[12] = JobInverse[index];
    desc[15] = JobFence[index];
    desc[31:16] = 16'h0100 + 16'(index);
    desc[95:32] = SrcBase + JobSpacing * 64'(index);
    desc[159:96] = DstBase + JobSpacing * 64'(index);
    desc[175:160] = 16'(JobSrcStride[index]);
    desc[191:176] = 16'(JobDstStride[index]);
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
      samples = new[size];
      foreach (samples[n]) samples[n] = {random_component(), random_component()};
      result = model.predict(desc, 1'b0, samples);
      if (4 * size * JobSrcStride[index] > JobSpacing ||
          4 * size * JobDstStride[index] > JobSpacing)
        $fatal(1, "ppl_gls_vectors: job %0d overlaps the next one", index);

      // the record of a load error carries no exponent, peak or saturation count
      error = result.error;
      if (JobLoadError[index] != NoInjection) begin
        if (error != ErrorNone || JobLoadError[index] >= int'(size))
          $fatal(1, "ppl_gls_vectors: job %0d cannot take a load error", index);
        error = ErrorLoad;
        result.exponent = 0;
        result.peak = 0;
        result.sat_count = 0;
      end
      if (JobRejected[index] != (result.error != ErrorNone))
        $fatal(1, "ppl_gls_vectors: job %0d gets check code %0d", index, result.error);

      $fdisplay(file, "%064h %0d %0d %0d %0d %0d %0d %0d", desc, size, result.exponent,
                result.peak, result.sat_count, error, JobLoadError[index], JobBatch[index]);
      foreach (samples[n]) $fdisplay(file, "%08h", samples[n]);
      if (error == ErrorNone) foreach (result.out[k]) $fdisplay(file, "%08h", result.out[k]);
    end
    $fclose(file);
    $display("ppl_gls_vectors: %0d jobs written to %s", NumJobs, path);
    $finish;
  end

endmodule
