package ppl_tests_pkg;
  import ppl_pkg::*;
  import ppl_tb_pkg::*;

  `include "ppl_test_fft_sizes.svh"
  `include "ppl_test_cover_scaling.svh"
  `include "ppl_test_size_switch.svh"
  `include "ppl_test_corners.svh"
  `include "ppl_test_conjugate.svh"
  `include "ppl_test_backpressure.svh"
  `include "ppl_test_rejected.svh"
  `include "ppl_test_read_error.svh"
  `include "ppl_test_drain_error.svh"
  `include "ppl_test_record_error.svh"
  `include "ppl_test_ring_full.svh"
  `include "ppl_test_in_place.svh"
  `include "ppl_test_overlap_inputs.svh"
  `include "ppl_test_reset.svh"
  `include "ppl_test_regs.svh"
  `include "ppl_test_perf.svh"
  `include "ppl_test_file.svh"
  `include "ppl_test_precoding_sizes.svh"
  `include "ppl_test_precoding_corners.svh"
  `include "ppl_test_modes.svh"
  `include "ppl_test_dynamic_stress.svh"
  `include "ppl_test_strides.svh"
  `include "ppl_test_fence.svh"
  `include "ppl_test_ring_resize.svh"
  `include "ppl_test_sat_count.svh"
  `include "ppl_test_stride_rate.svh"
  `include "ppl_test_status_race.svh"
  `include "ppl_test_ring_indices.svh"
  `include "ppl_test_ring_wrap.svh"
  `include "ppl_test_fetch_limit.svh"
  `include "ppl_test_reset_cut.svh"
  `include "ppl_test_cring_ahead.svh"
  `include "ppl_test_read_update.svh"
  `include "ppl_test_reg_lanes.svh"
  `include "ppl_test_driver_indices.svh"
  `include "ppl_test_twin_error.svh"
  `include "ppl_test_interleaved_outputs.svh"

  function automatic ppl_tb_test create(string name, ppl_tb_env env);
    ppl_test_fft_sizes fft_sizes;
    ppl_test_cover_scaling cover_scaling;
    ppl_test_size_switch size_switch;
    ppl_test_corners corners;
    ppl_test_conjugate conjugate;
    ppl_test_backpressure backpressure;
    ppl_test_rejected rejected;
    ppl_test_read_error read_error;
    ppl_test_drain_error drain_error;
    ppl_test_record_error record_error;
    ppl_test_ring_full ring_full;
    ppl_test_reset reset;
    ppl_test_regs regs;
    ppl_test_perf perf;
    ppl_test_file file;
    ppl_test_precoding_sizes precoding_sizes;
    ppl_test_precoding_corners precoding_corners;
    ppl_test_modes modes;
    ppl_test_dynamic_stress dynamic_stress;
    ppl_test_strides strides;
    ppl_test_fence fence;
    ppl_test_ring_resize ring_resize;
    ppl_test_sat_count sat_count;
    ppl_test_stride_rate stride_rate;
    ppl_test_in_place in_place;
    ppl_test_status_race status_race;
    ppl_test_ring_indices ring_indices;
    ppl_test_ring_wrap ring_wrap;
    ppl_test_fetch_limit fetch_limit;
    ppl_test_reset_cut reset_cut;
    ppl_test_cring_ahead cring_ahead;
    ppl_test_read_update read_update;
    ppl_test_reg_lanes reg_lanes;
    ppl_test_overlap_inputs overlap_inputs;
    ppl_test_driver_indices driver_indices;
    ppl_test_twin_error twin_error;
    ppl_test_interleaved_outputs interleaved_outputs;
    case (name)
      "fft_sizes": begin
        fft_sizes = new(env);
        return fft_sizes;
      end
      "cover_scaling": begin
        cover_scaling = new(env);
        return cover_scaling;
      end
      "size_switch": begin
        size_switch = new(env);
        return size_switch;
      end
      "corners": begin
        corners = new(env);
        return corners;
      end
      "conjugate": begin
        conjugate = new(env);
        return conjugate;
      end
      "backpressure": begin
        backpressure = new(env);
        return backpressure;
      end
      "rejected": begin
        rejected = new(env);
        return rejected;
      end
      "read_error": begin
        read_error = new(env);
        return read_error;
      end
      "drain_error": begin
        drain_error = new(env);
        return drain_error;
      end
      "record_error": begin
        record_error = new(env);
        return record_error;
      end
      "ring_full": begin
        ring_full = new(env);
        return ring_full;
      end
      "reset": begin
        reset = new(env);
        return reset;
      end
      "regs": begin
        regs = new(env);
        return regs;
      end
      "perf": begin
        perf = new(env);
        return perf;
      end
      "file": begin
        file = new(env);
        return file;
      end
      "precoding_sizes": begin
        precoding_sizes = new(env);
        return precoding_sizes;
      end
      "precoding_corners": begin
        precoding_corners = new(env);
        return precoding_corners;
      end
      "modes": begin
        modes = new(env);
        return modes;
      end
      "dynamic_stress": begin
        dynamic_stress = new(env);
        return dynamic_stress;
      end
      "strides": begin
        strides = new(env);
        return strides;
      end
      "fence": begin
        fence = new(env);
        return fence;
      end
      "ring_resize": begin
        ring_resize = new(env);
        return ring_resize;
      end
      "sat_count": begin
        sat_count = new(env);
        return sat_count;
      end
      "stride_rate": begin
        stride_rate = new(env);
        return stride_rate;
      end
      "in_place": begin
        in_place = new(env);
        return in_place;
      end
      "overlap_inputs": begin
        overlap_inputs = new(env);
        return overlap_inputs;
      end
      "status_race": begin
        status_race = new(env);
        return status_race;
      end
      "ring_indices": begin
        ring_indices = new(env);
        return ring_indices;
      end
      "ring_wrap": begin
        ring_wrap = new(env);
        return ring_wrap;
      end
      "fetch_limit": begin
        fetch_limit = new(env);
        return fetch_limit;
      end
      "reset_cut": begin
        reset_cut = new(env);
        return reset_cut;
      end
      "cring_ahead": begin
        cring_ahead = new(env);
        return cring_ahead;
      end
      "read_update": begin
        read_update = new(env);
        return read_update;
      end
      "reg_lanes": begin
        reg_lanes = new(env);
        return reg_lanes;
      end
      "driver_indices": begin
        driver_indices = new(env);
        return driver_indices;
      end
      "twin_error": begin
        twin_error = new(env);
        return twin_error;
      end
      "interleaved_outputs": begin
        interleaved_outputs = new(env);
        return interleaved_outputs;
      end
      default: return null;
    endcase
  endfunction

endpackage
