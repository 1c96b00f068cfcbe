package ppl_plan_pkg;

  import ppl_pkg::*;
  import ppl_size_rom_pkg::*;

  localparam int unsigned Radix8Log2 = 3;

  // pass list and per-size constants of a job that passed its checks
  // only the size, mode and schedule fields of the job are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ppl_plan_t plan_of(ppl_job_t job);
    ppl_plan_t plan;
    ppl_size_entry_t entry;
    logic [FirstLog2Width-1:0] first_log2;
    logic [PassWidth:0] two_passes;
    logic [PassWidth:0] three_end;
    ppl_radix_e radix;

    plan  = '0;
    entry = size_entry({job.p2, job.p3, job.p5});

    // 2-group radix list from P2
    unique case (job.p2)
      P2Width'(4), P2Width'(7), P2Width'(10): first_log2 = FirstLog2Width'(1);
      P2Width'(2), P2Width'(5), P2Width'(8), P2Width'(11): first_log2 = FirstLog2Width'(2);
      default: first_log2 = FirstLog2Width'(3);
    endcase
    unique case (job.p2)
      P2Width'(2), P2Width'(3): two_passes = (PassWidth + 1)'(1);
      P2Width'(4), P2Width'(5), P2Width'(6): two_passes = (PassWidth + 1)'(2);
      P2Width'(7), P2Width'(8), P2Width'(9): two_passes = (PassWidth + 1)'(3);
      default: two_passes = (PassWidth + 1)'(4);
    endcase
    three_end = two_passes + (PassWidth + 1)'(job.p3);

    plan.size = entry.size;
    plan.n2_log2 = job.p2;
    plan.p3 = job.p3;
    plan.p5 = job.p5;
    plan.n3 = entry.n3;
    plan.n5 = entry.n5;
    plan.n23 = entry.n23;
    plan.c2 = entry.c2;
    plan.c3 = entry.c3;
    plan.c5 = entry.c5;
    plan.place3 = entry.place3;
    plan.place5 = entry.place5;
    plan.num_passes = three_end + (PassWidth + 1)'(job.p5);
    plan.first_log2 = first_log2;

    for (int p = 0; p < MaxPasses; p++) begin
      if ((PassWidth + 1)'(p) < two_passes) begin
        if (p == 0) begin
          unique case (first_log2)
            FirstLog2Width'(1): radix = Radix2;
            FirstLog2Width'(2): radix = Radix4;
            default: radix = Radix8;
          endcase
          plan.passes[p].radix = radix;
          plan.passes[p].span_log2 = '0;
          // g is log2 r_0 minus one
          plan.passes[p].store_shift = StoreShiftWidth'(first_log2 - FirstLog2Width'(1));
          plan.passes[p].gain = GainWidth'(first_log2 - FirstLog2Width'(1));
        end else begin
          plan.passes[p].radix = Radix8;
          plan.passes[p].span_log2 = SpanLog2Width'(first_log2) + SpanLog2Width'(Radix8Log2 * (p - 1));
          plan.passes[p].store_shift = StoreShiftWidth'(2);
          plan.passes[p].gain = GainWidth'(2);
        end
        plan.passes[p].twiddle_shift = TwiddleShiftWidth'(MaxLog2N - Radix8Log2 * p)
            - TwiddleShiftWidth'(first_log2);
      end else if ((PassWidth + 1)'(p) < three_end) begin
        plan.passes[p].radix = Radix3;
        plan.passes[p].digit = PassDigitWidth'(p) - PassDigitWidth'(two_passes);
        plan.passes[p].store_shift = StoreShiftWidth'(2);
        plan.passes[p].gain = GainWidth'(1);
      end else if ((PassWidth + 1)'(p) < plan.num_passes) begin
        plan.passes[p].radix = Radix5;
        plan.passes[p].digit = PassDigitWidth'(p) - PassDigitWidth'(three_end);
        plan.passes[p].store_shift = StoreShiftWidth'(3);
        plan.passes[p].gain = GainWidth'(1);
      end
    end

    // mode-dependent shifts
    // Only fixed jobs have a checked schedule word, so the other modes keep zero fixed
    // shifts. Unscaled jobs have no gain, and the Winograd kernels still round away the
    // factor of 2 or 4 that they carry.
    unique case (job.mode)
      ModeFixed: begin
        plan.output_shift = job.schedule[OutShiftLsb+:OutputShiftWidth];
        for (int p = 0; p < MaxPasses; p++) begin
          plan.passes[p].fixed_shift = job.schedule[FixedShiftWidth*p+:FixedShiftWidth];
        end
      end
      ModeUnscaled: begin
        for (int p = 0; p < MaxPasses; p++) begin
          plan.passes[p].gain = '0;
          unique case (plan.passes[p].radix)
            Radix3:  plan.passes[p].store_shift = StoreShiftWidth'(1);
            Radix5:  plan.passes[p].store_shift = StoreShiftWidth'(2);
            default: plan.passes[p].store_shift = '0;
          endcase
        end
      end
      default: ;
    endcase
    return plan;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
