// Unit models chained over the jobs that the probes in vb_top report

typedef enum {
  JOB_RESET,
  JOB_EQ,
  JOB_EXTRACT,
  JOB_STORE,
  JOB_INTERP,
  JOB_FINT,
  JOB_CAPTURE,
  JOB_FFT,
  JOB_TAPEST,
  JOB_PILOT_LS,
  JOB_DD,
  JOB_ALIAS
} vb_job_kind_e;

// One job of one unit instance, with what went in and what came out
class vb_unit_job;
  vb_job_kind_e kind;
  string path;
  longint start_cycle;
  longint end_cycle;
  bit closed;
  bit aborted;

  // Descriptor and job inputs
  sym_desc_t desc;
  bit final_pass;
  bit trial;
  longint dec_err;
  int constellation;
  int avg_shift;
  bit noise_clear;
  bit set[MAX_BRANCHES];
  bit branch_ok[MAX_BRANCHES];
  bit ext_data;
  int ext_phase;
  int cpe;
  int ramp;
  int exponent;
  int ref_scale;
  est_mode_e est_mode;
  int tau_c;
  int pilot_phase;
  fft_mode_e mode;
  int est_exp[MAX_BRANCHES];

  // Tap-estimator job
  int tap_op;
  int tap_cap;
  int iter_cap;
  int search_win;
  int thresh_start;
  int thresh_fall;
  longint lse_thresh;
  int kernel[TBL_KERNEL_WORDS];
  int gain[TBL_GAIN_WORDS];
  int wr_set;
  int search_taps;
  int alias_from;
  int fallback_level;
  bit search_fallback;
  int tau_c_1d;

  // Alias-trial result of the sequencer
  bit alias_wins;

  // One-dimensional tap-value job
  int sweeps;
  int tap_count;
  int pilot_count;
  int value_index[$];
  cplx18_t value_written[$];

  // Decision-directed job and the first-pass stream it took
  int rel_min;
  carrier_kind_e stream_kinds[$];
  out_carrier_t stream_decisions[$];
  cplx18_t stream_h[MAX_BRANCHES][$];

  // Streams and memory traffic
  cplx18_t carriers[MAX_BRANCHES][$];
  cplx18_t memory[MAX_BRANCHES][int];
  grid_pilot_t pilots[$];
  grid_value_t grid[$];
  bit target_missing;

  // Window capture and transform
  int half;
  int sample_re[$];
  int sample_im[$];
  bit inverse;
  bit src_sample;
  int src_set;
  int result_set;

  // Equalizer results
  int mer;
  int mer_tag;
  bit mer_seen;

  function string describe();
    return $sformatf(
        "%s of tag %0d at %s, cycles %0d to %0d",
        kind.name(),
        desc.tag,
        path,
        start_cycle,
        end_cycle
    );
  endfunction
endclass

// Jobs of every probed instance in the order they started
class vb_probes;
  static vb_unit_job jobs[$];
  static int late;

  // Corrected samples of the front end checked against its model, and the
  // corrected stream of each branch by probe path, for the capture check
  static longint corrected_checked;
  static longint corrected_mismatches;
  static cplx12_t corrected[string][$];

  static function vb_unit_job open(vb_job_kind_e kind, string path, longint cycle);
    vb_unit_job job = new();
    job.kind = kind;
    job.path = path;
    job.start_cycle = cycle;
    job.closed = (kind == JOB_RESET);
    jobs.push_back(job);
    return job;
  endfunction

  // A job that is not done when its unit starts the next one was abandoned
  static function void abandon(vb_unit_job job, longint cycle);
    if (job == null || job.closed) return;
    job.aborted = 1'b1;
    close(job, cycle);
  endfunction

  static function void close(vb_unit_job job, longint cycle);
    if (job == null || job.closed) return;
    job.closed = 1'b1;
    job.end_cycle = cycle;
  endfunction
endclass

// Transform-memory reads of one client port, matched to their responses in order
class vb_read_tracker;
  static int unmatched;
  string name;
  int groups[$];

  function new(string name);
    this.name = name;
  endfunction

  function void request(tm_req_t req);
    if (req.valid && !req.write) groups.push_back(int'(req.group));
  endfunction

  // In 2K the upper group bits are ignored
  function void response(tm_rsp_t rsp, vb_unit_job job, int branch, longint cycle);
    int group;
    if (!rsp.valid) return;
    if (groups.size() == 0) begin
      unmatched++;
      if (unmatched <= 4)
        $display(
            "MODEL MISMATCH: %s: transform-memory response without a read at cycle %0d", name, cycle
        );
      return;
    end
    group = groups.pop_front();
    if (job == null) return;
    if (job.desc.mode == MODE_2K) group = group % 512;
    for (int lane = 0; lane < 4; lane++) job.memory[branch][4*group+lane] = rsp.rdata[lane];
  endfunction
endclass

// Expected output symbol of the model
class vb_model_symbol;
  logic [31:0] user;
  logic [31:0] data[$];
  int mer;
  longint job_cycle;
endclass

// Extraction, pilot store, time and frequency interpolation and equalizer,
// each fed the inputs its unit received and checked on what the unit gave.
// The data carriers that reach the equalizer must be those extracted for the
// same tag, and the estimate it reads must be the last image frequency
// interpolation wrote to that set, so the stages are chained bit for bit.
class vb_top_model;
  localparam int SHOWN = 4;

  int branches;
  vb_tables tables;
  vb_pilot_model pilot;
  vb_tint_model tint[MAX_BRANCHES];
  vb_fint_model fint[MAX_BRANCHES];
  vb_eq_model eq;

  // Branch of each probed instance path
  int branch_of[string];

  // Epoch of every stored symbol by branch and tag, and grid searches checked
  // against the whole-grid rule
  int stored_epoch[MAX_BRANCHES][int];
  int stored_phase[MAX_BRANCHES][int];
  int whole_checked;

  // Data extractions by branch and tag, and the last image per branch and set
  cplx18_t extracted[MAX_BRANCHES][int][];
  grid_pilot_t extracted_pilots[MAX_BRANCHES][int][$];
  int interp_tag[MAX_BRANCHES];
  int interp_invalid[MAX_BRANCHES];
  cplx18_t image[MAX_BRANCHES][2][];
  bit image_written[MAX_BRANCHES][2];

  // Captured windows per branch and sample-buffer half, and the transform of
  // a window per branch and memory set
  vb_fft_fx_model fft;
  longint captured_re[MAX_BRANCHES][2][];
  longint captured_im[MAX_BRANCHES][2][];
  bit captured[MAX_BRANCHES][2];
  cplx18_t spectrum[MAX_BRANCHES][2][];
  int spectrum_exponent[MAX_BRANCHES][2];
  bit spectrum_written[MAX_BRANCHES][2];
  int spectrum_checked;
  int spectrum_mismatches;
  int windows_checked;
  int window_mismatches;

  // Scale of every set image, so that the carrier-scale value of an estimate
  // word is the word times 2^scale. A tap vector has the scale of the
  // estimate it will transform into.
  int image_scale[MAX_BRANCHES][2];

  // Tap estimator per branch, the scale of its held list, and whether the
  // list is known
  vb_tapest_model tapest[MAX_BRANCHES];
  int list_scale[MAX_BRANCHES];
  bit list_known[MAX_BRANCHES];

  // Window offsets of the symbol the held list was searched on and of the
  // symbol last interpolated, and the tap jobs of output symbols without a
  // whole grid that re-timed a list from another window
  int list_offset[MAX_BRANCHES];
  int target_offset[MAX_BRANCHES];
  int held_jobs;
  int held_retimed;

  // Fallback to the interpolated estimate: searches checked, a fallback that
  // no tap job may follow until the next search, each branch's fallback in
  // the symbol on its way out, and the output symbols with one. A
  // one-dimensional search that fails the check keeps its taps while one lies
  // beyond the own-pilot reach, counted apart.
  int fallback_checked;
  int fallback_searches;
  int fallback_kept;
  bit fallback_open[MAX_BRANCHES];
  bit fallback_symbol[MAX_BRANCHES];
  int fallback_symbols;  bit search_fell;
  vb_pilot_ls_model pilot_ls;

  // Decision-directed pass: the first equalizer pass and its job meet here,
  // whichever the probes report first
  vb_dd_model dd;
  vb_unit_job dd_pending;
  bit first_ready;
  carrier_kind_e first_kinds[$];
  out_carrier_t first_outputs[$];
  cplx18_t first_y[MAX_BRANCHES][];
  cplx18_t first_h[MAX_BRANCHES][$];
  int exponent_checked;
  int exponent_mismatches;

  // Jobs on sets the model knows, and those it could not predict
  int set_transforms;
  int tap_jobs;
  int dd_jobs;
  int unknown_jobs;

  // Alias trial: centre of each branch's last grid search, the decision error
  // of a trial pass until the first pass of its symbol, and the results due
  int grid_tau_c[MAX_BRANCHES];
  int last_op[MAX_BRANCHES];
  bit after_grid[MAX_BRANCHES];
  bit one_dim_seen[MAX_BRANCHES];
  int alias_writes_checked;
  guard_e last_guard;
  bit trial_open;
  int trial_tag;
  longint trial_err;
  bit alias_due[$];
  int alias_rules_checked;
  int alias_results_checked;
  int alias_wins_expected;
  int alias_dropped;

  vb_model_symbol expected[$];
  int last_mer = 0;
  int last_mer_tag = -1;

  // Jobs and mismatches per stage
  int checked[vb_job_kind_e];
  int mismatches[vb_job_kind_e];
  int delay_checked;
  int delay_mismatches;
  int estimate_checked;
  int estimate_mismatches;
  int unknown_grid;
  int invariant_checked;
  int invariant_violations;
  int next_job;

  // Branch 0 record for the floating-point comparison, off while 0
  int record_fd = 0;

  function new(int branches, vb_tables tables, logic [31:0] coefficient_words[$]);
    this.branches = branches;
    this.tables = tables;
    pilot = new(tables);
    for (int b = 0; b < MAX_BRANCHES; b++) begin
      tint[b] = new();
      fint[b] = new();
      fint[b].load_apb_words(coefficient_words);
      tapest[b] = new();
      list_known[b] = 1'b1;
    end
    eq  = new(branches);
    fft = new();
    dd  = new();
    pilot_ls = new();
  endfunction

  // Branch from the last index in brackets of the instance path, 0 without one
  function int branch(string path);
    int open_at = -1;
    int close_at = -1;
    if (branch_of.exists(path)) return branch_of[path];
    for (int i = path.len() - 1; i >= 0 && open_at < 0; i--) begin
      if (path[i] == "]" && close_at < 0) close_at = i;
      if (path[i] == "[" && close_at > 0) open_at = i;
    end
    branch_of[path] = 0;
    if (branches > 1 && open_at >= 0)
      branch_of[path] = path.substr(open_at + 1, close_at - 1).atoi();
    $display("model: %s is branch %0d", path, branch_of[path]);
    return branch_of[path];
  endfunction

  function void mismatch(vb_job_kind_e kind, string message);
    mismatches[kind]++;
    if (mismatches[kind] <= SHOWN) $display("MODEL MISMATCH: %s", message);
  endfunction

  // Jobs still open at the end of a run never finished
  function void finish();
    for (int n = next_job; n < vb_probes::jobs.size(); n++)
    vb_probes::abandon(vb_probes::jobs[n], vb_probes::jobs[n].start_cycle);
    process();
  endfunction

  // Every closed job up to the first one still open, in start order
  function void process();
    while (next_job < vb_probes::jobs.size() && vb_probes::jobs[next_job].closed) begin
      run_job(vb_probes::jobs[next_job]);
      next_job++;
    end
  endfunction

  function void run_job(vb_unit_job job);
    if (!checked.exists(job.kind)) begin
      checked[job.kind] = 0;
      mismatches[job.kind] = 0;
    end
    if (job.aborted) begin
      $display("model: %s abandoned", job.describe());
      return;
    end
    checked[job.kind]++;
    case (job.kind)
      JOB_RESET: begin
        if (job.path.len() > 0) begin
          tint[branch(job.path)].reset();
          eq.clear();
          image_written[branch(job.path)] = '{1'b0, 1'b0};
          tapest[branch(job.path)].reset();
          list_known[branch(job.path)] = 1'b1;
          dd_pending = null;
          first_ready = 1'b0;
          spectrum_written[branch(job.path)] = '{1'b0, 1'b0};
          captured[branch(job.path)] = '{1'b0, 1'b0};
          trial_open = 1'b0;
          alias_due.delete();
          after_grid[branch(job.path)] = 1'b0;
          fallback_open[branch(job.path)] = 1'b0;
          fallback_symbol[branch(job.path)] = 1'b0;
          stored_epoch[branch(job.path)].delete();
          stored_phase[branch(job.path)].delete();
        end
      end
      JOB_EXTRACT: run_extract(job);
      JOB_STORE: begin
        tint[branch(job.path)].store(job.desc, job.pilots);
        stored_epoch[branch(job.path)][int'(job.desc.tag)] = int'(job.desc.epoch);
        stored_phase[branch(job.path)][int'(job.desc.tag)] = int'(job.desc.pilot_phase);
      end
      JOB_INTERP: run_interp(job);
      JOB_FINT: run_fint(job);
      JOB_EQ: run_eq(job);
      JOB_CAPTURE: run_capture(job);
      JOB_FFT: run_fft(job);
      JOB_TAPEST: run_tapest(job);
      JOB_PILOT_LS: run_pilot_ls(job);
      JOB_DD: begin
        dd_pending = job;
        run_dd();
      end
      JOB_ALIAS: run_alias(job);
      default: ;
    endcase
  endfunction

  function void run_capture(vb_unit_job job);
    int b = branch(job.path);
    int size = (job.mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    captured[b][job.half] = 1'b0;
    if (job.sample_re.size() != size) begin
      mismatch(JOB_CAPTURE, $sformatf(
               "%s: %0d samples captured into half %0d, %0d expected",
               job.describe(),
               job.sample_re.size(),
               job.half,
               size
               ));
      return;
    end
    captured_re[b][job.half] = new[size];
    captured_im[b][job.half] = new[size];
    foreach (job.sample_re[t]) begin
      captured_re[b][job.half][t] = job.sample_re[t];
      captured_im[b][job.half][t] = job.sample_im[t];
    end
    captured[b][job.half] = 1'b1;
    check_window(job, b);
  endfunction

  // A captured window must be a run of consecutive corrected samples of its
  // branch. Where it starts is the loops' decision and is not predicted.
  function void check_window(vb_unit_job job, int b);
    string source = "";
    int size = job.sample_re.size();
    int found = -1;
    bit same;
    foreach (vb_probes::corrected[path]) if (branch(path) == b) source = path;
    if (source.len() == 0) return;
    windows_checked++;
    for (
        int start = vb_probes::corrected[source].size() - size; start >= 0 && found < 0; start--
    ) begin
      same = 1'b1;
      for (int t = 0; t < size && same; t++) begin
        same = vb_probes::corrected[source][start+t].re == job.sample_re[t] &&
            vb_probes::corrected[source][start+t].im == job.sample_im[t];
      end
      if (same) found = start;
    end
    if (found < 0) begin
      window_mismatches++;
      if (window_mismatches <= SHOWN)
        $display(
            "MODEL MISMATCH: %s: the window is no run of corrected samples of branch %0d",
            job.describe(),
            b
        );
    end
  endfunction

  // Transforms of a captured window give a spectrum, transforms of a set
  // whose image is known give a new image with the scale moved by the
  // exponent. Any other job leaves its result set unknown.
  function void run_fft(vb_unit_job job);
    int b = branch(job.path);
    int log2_points = (job.mode == MODE_8K) ? FFT_LOG2_MAX : FFT_LOG2_2K;
    longint source_re[];
    longint source_im[];
    bit source_known;
    int source_scale;

    // The result can land in the source set, so the source is looked at first
    source_known = !job.src_sample && image_written[b][job.src_set];
    source_scale = image_scale[b][job.src_set];
    spectrum_written[b][job.result_set] = 1'b0;
    image_written[b][job.result_set] = 1'b0;
    if (!job.src_sample) begin
      if (!source_known) begin
        unknown_jobs++;
        return;
      end
      set_transforms++;
      source_re = new[1 << log2_points];
      source_im = new[1 << log2_points];
      foreach (source_re[n]) begin
        source_re[n] = image[b][job.src_set][n].re;
        source_im[n] = image[b][job.src_set][n].im;
      end
      fft.transform(source_re, source_im, log2_points, job.inverse);
      if (fft.exponent != job.exponent) begin
        mismatch(JOB_FFT, $sformatf(
                 "%s: exponent %0d, model %0d", job.describe(), job.exponent, fft.exponent));
        return;
      end
      image[b][job.result_set] = new[fft.result_re.size()];
      foreach (fft.result_re[n]) begin
        image[b][job.result_set][n].re = MANT_W'(fft.result_re[n]);
        image[b][job.result_set][n].im = MANT_W'(fft.result_im[n]);
      end
      image_scale[b][job.result_set]   = source_scale + fft.exponent;
      image_written[b][job.result_set] = 1'b1;
      return;
    end
    if (!captured[b][job.half]) begin
      mismatch(JOB_FFT, $sformatf(
               "%s: transform of half %0d, which holds no complete window", job.describe(), job.half
               ));
      return;
    end
    fft.transform(captured_re[b][job.half], captured_im[b][job.half], log2_points, 1'b0);
    if (fft.exponent != job.exponent) begin
      mismatch(JOB_FFT, $sformatf(
               "%s: exponent %0d, model %0d", job.describe(), job.exponent, fft.exponent));
      return;
    end
    spectrum[b][job.result_set] = new[fft.result_re.size()];
    foreach (fft.result_re[n]) begin
      spectrum[b][job.result_set][n].re = MANT_W'(fft.result_re[n]);
      spectrum[b][job.result_set][n].im = MANT_W'(fft.result_im[n]);
    end
    spectrum_exponent[b][job.result_set] = fft.exponent;
    spectrum_written[b][job.result_set]  = 1'b1;
  endfunction

  // Bins an extraction read against the transform of its window
  function void check_spectrum(vb_unit_job job, int b);
    int set = job.set[0];
    bit bad = 1'b0;
    if (!spectrum_written[b][set]) return;
    spectrum_checked++;
    if (job.exponent != spectrum_exponent[b][set]) begin
      bad = 1'b1;
      if (spectrum_mismatches < SHOWN)
        $display(
            "MODEL MISMATCH: %s: exponent %0d, transform of set %0d has %0d",
            job.describe(),
            job.exponent,
            set,
            spectrum_exponent[b][set]
        );
    end
    foreach (job.memory[0][n]) begin
      if (bad) break;
      if (n < spectrum[b][set].size() && job.memory[0][n] !== spectrum[b][set][n]) begin
        bad = 1'b1;
        if (spectrum_mismatches < SHOWN)
          $display(
              "MODEL MISMATCH: %s: bin %0d reads (%0d, %0d), transform model (%0d, %0d)",
              job.describe(),
              n,
              job.memory[0][n].re,
              job.memory[0][n].im,
              spectrum[b][set][n].re,
              spectrum[b][set][n].im
          );
      end
    end
    if (bad) spectrum_mismatches++;
  endfunction

  function void run_extract(vb_unit_job job);
    int b = branch(job.path);
    cplx18_t read_bins[];
    cplx18_t data[];
    grid_pilot_t pilots[$];
    int sat_count;
    int size = (job.desc.mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    int shown = 0;
    check_spectrum(job, b);
    last_guard = job.desc.guard;
    read_bins = new[size];
    foreach (read_bins[n]) read_bins[n] = job.memory[0].exists(n) ? job.memory[0][n] : '0;
    pilot.ramp = job.ramp;
    pilot.extract(job.desc.mode, job.ext_phase, job.cpe, job.exponent, job.ref_scale, read_bins,
                  data, pilots, sat_count);
    if (job.ext_data) begin
      extracted[b][int'(job.desc.tag)] = data;
      if (record_fd != 0 && b == 0) begin
        $fwrite(record_fd, "Y %0d %0d %0d %0d %0d", job.desc.tag, job.desc.mode,
                job.desc.pilot_phase, job.desc.win_offset, job.desc.epoch);
        record_carriers(data);
      end
      if (job.carriers[0].size() != data.size()) begin
        mismatch(JOB_EXTRACT, $sformatf(
                 "%s: %0d carriers out, %0d expected",
                 job.describe(),
                 job.carriers[0].size(),
                 data.size()
                 ));
        return;
      end
      foreach (data[k]) begin
        if (job.carriers[0][k] !== data[k]) begin
          mismatch(JOB_EXTRACT, $sformatf(
                   "%s: carrier %0d is (%0d, %0d), model (%0d, %0d)",
                   job.describe(),
                   k,
                   job.carriers[0][k].re,
                   job.carriers[0][k].im,
                   data[k].re,
                   data[k].im
                   ));
          return;
        end
      end
    end else begin
      extracted_pilots[b][int'(job.desc.tag)] = job.pilots;
      if (job.pilots.size() != pilots.size()) begin
        mismatch(
            JOB_EXTRACT, $sformatf(
            "%s: %0d pilots out, %0d expected", job.describe(), job.pilots.size(), pilots.size()));
        return;
      end
      foreach (pilots[n]) begin
        if (job.pilots[n] !== pilots[n]) begin
          mismatch(JOB_EXTRACT, $sformatf(
                   "%s: pilot %0d at grid %0d is (%0d, %0d), model grid %0d (%0d, %0d)",
                   job.describe(),
                   n,
                   job.pilots[n].grid,
                   job.pilots[n].value.re,
                   job.pilots[n].value.im,
                   pilots[n].grid,
                   pilots[n].value.re,
                   pilots[n].value.im
                   ));
          return;
        end
      end
    end
  endfunction

  function void run_interp(vb_unit_job job);
    int b = branch(job.path);
    grid_value_t values[$];
    bit known[$];
    interp_tag[b] = int'(job.desc.tag);
    target_offset[b] = int'(job.desc.win_offset);
    tint[b].interpolate(job.desc, job.est_mode, tables.continual, values, known);
    interp_invalid[b] = 0;
    foreach (values[g]) if (job.est_mode != EST_2D || !values[g].valid) interp_invalid[b]++;
    if (job.target_missing != tint[b].target_missing) begin
      mismatch(JOB_INTERP, $sformatf(
               "%s: target missing %0d, model %0d",
               job.describe(),
               job.target_missing,
               tint[b].target_missing
               ));
      return;
    end
    if (job.grid.size() != values.size()) begin
      mismatch(
          JOB_INTERP, $sformatf(
          "%s: %0d grid values out, %0d expected", job.describe(), job.grid.size(), values.size()));
      return;
    end
    foreach (values[g]) begin
      if (!known[g]) begin
        unknown_grid++;
        continue;
      end
      if (job.grid[g] !== values[g]) begin
        mismatch(JOB_INTERP, $sformatf(
                 "%s: grid %0d is valid %0d own %0d (%0d, %0d), model valid %0d own %0d (%0d, %0d)",
                 job.describe(),
                 g,
                 job.grid[g].valid,
                 job.grid[g].own_pilot,
                 job.grid[g].value.re,
                 job.grid[g].value.im,
                 values[g].valid,
                 values[g].own_pilot,
                 values[g].value.re,
                 values[g].value.im
                 ));
        return;
      end
    end
  endfunction

  function void run_fint(vb_unit_job job);
    int b = branch(job.path);
    int set = int'(job.set[0]);
    fint[b].interpolate(job.mode, job.est_mode, job.pilot_phase, job.tau_c, job.grid);
    image[b][set] = fint[b].image;
    image_scale[b][set] = 0;
    image_written[b][set] = 1'b1;
    if (record_fd != 0 && b == 0)
      $fwrite(record_fd, "F %0d %0d %0d\n", interp_tag[b], job.tau_c, job.est_mode);
    spectrum_written[b][set] = 1'b0;
    if (job.est_mode == EST_1D) check_invariant(job, b);
    if (job.memory[0].size() != fint[b].image.size()) begin
      mismatch(JOB_FINT, $sformatf(
               "%s: %0d memory written, %0d expected",
               job.describe(),
               job.memory[0].size(),
               fint[b].image.size()
               ));
      return;
    end
    foreach (fint[b].image[n]) begin
      if (!job.memory[0].exists(n) || job.memory[0][n] !== fint[b].image[n]) begin
        mismatch(JOB_FINT, $sformatf(
                 "%s: position %0d is (%0d, %0d), model (%0d, %0d)",
                 job.describe(),
                 n,
                 job.memory[0][n].re,
                 job.memory[0][n].im,
                 fint[b].image[n].re,
                 fint[b].image[n].im
                 ));
        return;
      end
    end
  endfunction

  // In one-dimensional mode the written estimate at every pilot of the symbol
  // is the pilot's LS value within one LSB. The symbol is the target of the
  // last interpolation job of the branch, whose grid this job took.
  function void check_invariant(vb_unit_job job, int b);
    vb_carrier_map map = new(job.mode, tables.continual, tables.tps);
    grid_pilot_t pilots[$];
    cplx18_t written;
    int position;
    int tag = interp_tag[b];
    bit bad = 1'b0;
    if (!extracted_pilots[b].exists(tag)) return;
    pilots = extracted_pilots[b][tag];
    invariant_checked++;
    foreach (pilots[n]) begin
      position = map.bin_of(GRID_STEP * int'(pilots[n].grid));
      written  = job.memory[0].exists(position) ? job.memory[0][position] : '0;
      if (written.re - pilots[n].value.re > 1 || pilots[n].value.re - written.re > 1 ||
          written.im - pilots[n].value.im > 1 || pilots[n].value.im - written.im > 1) begin
        if (!bad && invariant_violations < SHOWN)
          $display(
              "INVARIANT: %s: pilot at carrier %0d of tag %0d has LS (%0d, %0d), estimate (%0d, %0d)",
              job.describe(),
              GRID_STEP * int'(pilots[n].grid),
              tag,
              pilots[n].value.re,
              pilots[n].value.im,
              written.re,
              written.im
          );
        bad = 1'b1;
      end
    end
    if (bad) invariant_violations++;
  endfunction

  function void run_eq(vb_unit_job job);
    vb_carrier_map map;
    vb_model_symbol symbol;
    cplx18_t h[MAX_BRANCHES][];
    cplx18_t y[MAX_BRANCHES][];
    int tag = int'(job.desc.tag);
    int set;
    int position;
    fft_mode_e mode;
    bit delay_bad;
    bit estimate_bad;

    // Take the mode through a variable. Verilator 5.052 passes a packed-struct field to a
    // constructor without masking it, so an odd window offset in the bit above read as 8K.
    mode = job.desc.mode;
    map  = new(mode, tables.continual, tables.tps);
    if (job.noise_clear) eq.clear();
    for (int b = 0; b < branches; b++) begin
      h[b] = new[map.carrier_count];
      y[b] = new[map.carrier_count];
      set  = int'(job.set[b]);

      // Received carriers through the data delay
      delay_checked++;
      delay_bad = 1'b0;
      if (!extracted[b].exists(tag)) begin
        delay_bad = 1'b1;
        $display("MODEL MISMATCH: %s: no data extraction of tag %0d on branch %0d", job.describe(),
                 tag, b);
      end else if (job.carriers[b].size() != map.carrier_count) begin
        delay_bad = 1'b1;
        $display(
            "MODEL MISMATCH: %s: %0d carriers from the data delay on branch %0d, descriptor mode %0d",
            job.describe(), job.carriers[b].size(), b, job.desc.mode);
      end else begin
        foreach (y[b][k]) begin
          y[b][k] = job.carriers[b][k];
          if (y[b][k] !== extracted[b][tag][k] && !delay_bad) begin
            delay_bad = 1'b1;
            if (delay_mismatches < SHOWN)
              $display(
                  "MODEL MISMATCH: %s: branch %0d carrier %0d from the data delay is (%0d, %0d), extracted (%0d, %0d)",
                  job.describe(),
                  b,
                  k,
                  y[b][k].re,
                  y[b][k].im,
                  extracted[b][tag][k].re,
                  extracted[b][tag][k].im
              );
          end
        end
      end
      if (delay_bad) delay_mismatches++;
      if (job.carriers[b].size() < map.carrier_count) return;

      // Estimate as frequency interpolation wrote it
      estimate_checked++;
      estimate_bad = 1'b0;
      for (int k = 0; k < map.carrier_count; k++) begin
        position = map.bin_of(k);
        h[b][k]  = job.memory[b].exists(position) ? job.memory[b][position] : '0;
        if (map.kind(k, int'(job.desc.pilot_phase)) != CARRIER_DATA || estimate_bad) continue;
        if (!image_written[b][set] || h[b][k] !== image[b][set][position]) begin
          estimate_bad = 1'b1;
          if (estimate_mismatches < SHOWN)
            $display(
                "MODEL MISMATCH: %s: branch %0d position %0d of set %0d reads (%0d, %0d), %s",
                job.describe(),
                b,
                position,
                set,
                h[b][k].re,
                h[b][k].im,
                image_written[b][set] ? $sformatf(
                    "written as (%0d, %0d)", image[b][set][position].re, image[b][set][position].im
                ) : "never written"
            );
        end
      end
      if (estimate_bad) estimate_mismatches++;
    end

    // Estimate exponent from the scale of the image read
    for (int b = 0; b < branches; b++) begin
      set = int'(job.set[b]);
      eq.est_exp[b] = image_written[b][set] ? image_scale[b][set] : job.est_exp[b];
      if (!image_written[b][set]) continue;
      exponent_checked++;
      if (job.est_exp[b] != image_scale[b][set]) begin
        exponent_mismatches++;
        if (exponent_mismatches <= SHOWN)
          $display(
              "MODEL MISMATCH: %s: branch %0d estimate exponent %0d, model %0d",
              job.describe(),
              b,
              job.est_exp[b],
              image_scale[b][set]
          );
      end
    end

    foreach (eq.branch_ok[b]) eq.branch_ok[b] = job.branch_ok[b];

    if (record_fd != 0 && job.final_pass) begin
      $fwrite(record_fd, "H %0d %0d %0d %0d", tag, eq.noise_valid, eq.noise[0], eq.est_exp[0]);
      record_carriers(h[0]);
    end
    eq.equalize(map, int'(job.desc.pilot_phase), job.constellation, job.final_pass, job.avg_shift,
                h, y);
    if (job.dec_err != eq.dec_err)
      mismatch(JOB_EQ, $sformatf(
               "%s: %s pass decision error %0d, model %0d",
               job.describe(),
               job.trial ? "trial" : job.final_pass ? "final" : "first",
               job.dec_err,
               eq.dec_err
               ));

    // The trial pass sends nothing and feeds no decision-directed job. The
    // next pass of the same symbol decides the result.
    if (job.trial) begin
      if (trial_open) alias_dropped++;
      trial_open = 1'b1;
      trial_tag  = tag;
      trial_err  = eq.dec_err;
      return;
    end
    if (trial_open) begin
      if (tag == trial_tag) alias_due.push_back(trial_err < eq.dec_err);
      else alias_dropped++;
      trial_open = 1'b0;
    end
    if (!job.final_pass) begin
      first_kinds   = eq.kinds;
      first_outputs = eq.outputs;
      for (int b = 0; b < branches; b++) begin
        first_y[b] = y[b];
        first_h[b] = eq.scaled[b];
      end
      first_ready = 1'b1;
      run_dd();
      return;
    end
    symbol = new();
    symbol.user = '0;
    symbol.user[TAG_W-1:0] = job.desc.tag;
    if (job.desc.frame_sync) begin
      symbol.user[16] = 1'b1;
      symbol.user[23:17] = 7'(job.desc.sym_in_frame);
      symbol.user[31:24] = 8'(job.desc.frame_cnt);
    end
    foreach (eq.outputs[c]) symbol.data.push_back(32'(eq.outputs[c]));
    symbol.mer = eq.mer;
    last_mer = eq.mer;
    last_mer_tag = tag;
    symbol.job_cycle = job.start_cycle;
    expected.push_back(symbol);
    for (int b = 0; b < branches; b++) begin
      if (fallback_symbol[b]) begin
        fallback_symbols++;
        break;
      end
    end
    fallback_symbol = '{default: 1'b0};
    if (!job.mer_seen || job.mer != eq.mer || job.mer_tag != tag)
      mismatch(JOB_EQ, $sformatf(
               "%s: MER %0d for tag %0d (seen %0d), model %0d",
               job.describe(),
               job.mer,
               job.mer_tag,
               job.mer_seen,
               eq.mer
               ));
  endfunction

  // Tap jobs on the image of the set they read. A search or values job
  // rewrites the residual, a write job the tap vector of the other set,
  // whose scale is that of the list's values over N. The values sit one
  // exponent step above the CIR they were found in.
  function void run_tapest(vb_unit_job job);
    int b = branch(job.path);
    tapest[b].load_tables(job.kernel, job.gain);
    if (job.tap_op == 0) check_whole_grid(job, b);
    if (fallback_open[b] && job.tap_op > 1)
      mismatch(JOB_TAPEST, $sformatf(
               "%s: tap operation %0d after a search that fell back", job.describe(), job.tap_op));
    search_fell = job.search_fallback;
    run_tapest_op(job);
    if (job.tap_op <= 1) begin
      fallback_open[b] = search_fell;
      if (job.tap_op == 0) fallback_symbol[b] = search_fell;
      else fallback_symbol[b] = fallback_symbol[b] || search_fell;
    end
    if (job.tap_op == 0) after_grid[b] = (job.search_taps != 0) && !search_fell;
    if (job.tap_op == 1) after_grid[b] = 1'b0;
    last_op[b] = job.trial ? 4 : job.tap_op;
  endfunction

  function void run_tapest_op(vb_unit_job job);
    int b = branch(job.path);
    int rd = int'(job.set[0]);
    int size = vb_tapest_model::size_of(job.mode);
    int log2_points = (job.mode == MODE_8K) ? FFT_LOG2_MAX : FFT_LOG2_2K;
    int target;
    bit bad = 1'b0;
    if (job.tap_op == 3) begin
      target = job.wr_set;
      image_written[b][target] = 1'b0;
      spectrum_written[b][target] = 1'b0;
      if (!list_known[b]) begin
        unknown_jobs++;
        return;
      end
      tap_jobs++;
      if (job.trial) begin
        check_alias_rule(job);
        tapest[b].write_trial(job.mode, target, job.tau_c, job.alias_from);
      end else begin
        check_no_trial(job, b);
        tapest[b].write(job.mode, target, list_offset[b] - int'(job.desc.win_offset));
      end
      image[b][target] = new[size];
      foreach (image[b][target][n]) image[b][target][n] = tapest[b].memory[target][n];
      image_scale[b][target]   = list_scale[b] - log2_points;
      image_written[b][target] = 1'b1;
    end else begin
      target = rd;
      spectrum_written[b][rd] = 1'b0;
      if (job.tap_op == 0) begin
        grid_tau_c[b] = job.tau_c;
        one_dim_seen[b] = 1'b0;
        if (record_fd != 0 && b == 0)
          $fwrite(record_fd, "U %0d %0d\n", job.desc.tag, job.tau_c_1d);
      end
      if (!image_written[b][rd]) begin
        if (job.tap_op != 2) list_known[b] = (job.search_taps == 0) && list_known[b];
        else list_known[b] = 1'b0;
        unknown_jobs++;
        return;
      end
      tap_jobs++;
      for (int n = 0; n < size; n++) tapest[b].memory[rd][n] = image[b][rd][n];
      if (job.tap_op == 2) begin
        tapest[b].values(job.mode, job.tau_c, rd);
      end else begin
        tapest[b].search(job.tap_op, job.mode, job.tau_c, job.tap_cap, job.iter_cap, job.search_win,
                         job.thresh_start, job.thresh_fall, job.lse_thresh, rd,
                         image_scale[b][rd]);
        if (tapest[b].search_taps != job.search_taps)
          mismatch(JOB_TAPEST, $sformatf(
                   "%s: search committed %0d taps, model %0d",
                   job.describe(),
                   job.search_taps,
                   tapest[b].search_taps
                   ));
        if (tapest[b].search_taps != 0) begin
          list_scale[b]  = image_scale[b][rd] + 1;
          list_offset[b] = int'(job.desc.win_offset);
        end
        search_fell = tapest[b].falls_back(job.fallback_level, image_scale[b][rd], job.mode);
        if (search_fell && job.est_mode == EST_1D &&
            tapest[b].beyond_reach(job.mode, job.tau_c_1d)) begin
          search_fell = 1'b0;
          fallback_kept++;
        end
        if (search_fell) tapest[b].estimate = 1'b0;
        if (search_fell && job.tap_op == 0) tapest[b].rejected = 1'b1;
        fallback_checked++;
        if (search_fell) fallback_searches++;
        if (search_fell != job.search_fallback)
          mismatch(JOB_TAPEST, $sformatf(
                   "%s: fallback %0d with LSE %0d and stop %0d, model %0d",
                   job.describe(),
                   job.search_fallback,
                   tapest[b].lse,
                   tapest[b].stop,
                   search_fell
                   ));
      end
      foreach (image[b][rd][n]) image[b][rd][n] = tapest[b].memory[rd][n];
    end

    // Every word the job wrote, at its last write
    foreach (job.memory[0][n]) begin
      if (bad) break;
      if (n >= size || job.memory[0][n] !== tapest[b].memory[target][n]) begin
        bad = 1'b1;
        mismatch(JOB_TAPEST, $sformatf(
                 "%s: operation %0d wrote (%0d, %0d) at %0d, model (%0d, %0d)",
                 job.describe(),
                 job.tap_op,
                 job.memory[0][n].re,
                 job.memory[0][n].im,
                 n,
                 tapest[b].memory[target][n%FFT_N_MAX].re,
                 tapest[b].memory[target][n%FFT_N_MAX].im
                 ));
      end
    end
    if (job.tap_op == 3 && job.memory[0].size() != size)
      mismatch(JOB_TAPEST, $sformatf(
               "%s: %0d words of the tap vector written, %0d expected",
               job.describe(),
               job.memory[0].size(),
               size
               ));
  endfunction

  // A grid search runs only on a target whose grid has every pilot phase
  // filled from its own epoch. The rule is checked, and so is the grid itself.
  function void check_whole_grid(vb_unit_job job, int b);
    int tag = interp_tag[b];
    whole_checked++;
    if (!stored_epoch[b].exists(tag)) begin
      mismatch(JOB_TAPEST, $sformatf("%s: grid search on tag %0d, which was never stored",
                                     job.describe(), tag));
      return;
    end
    if (interp_invalid[b] != 0)
      mismatch(JOB_TAPEST, $sformatf(
               "%s: grid search on tag %0d of epoch %0d, whose grid has %0d positions without a pilot of the epoch",
               job.describe(),
               tag,
               stored_epoch[b][tag],
               interp_invalid[b]
               ));
    if (!whole_grid(b, tag))
      mismatch(JOB_TAPEST, $sformatf(
               "%s: grid search on tag %0d, whose epoch %0d has not carried all four pilot phases",
               job.describe(),
               tag,
               stored_epoch[b][tag]
               ));
  endfunction

  // Whole when every pilot phase is carried by a stored symbol of the target's
  // epoch that is stored up to the target or lies at most three tags after it.
  // Drops keep the epoch, so its tags need not be consecutive.
  function bit whole_grid(int b, int tag);
    int epoch = stored_epoch[b][tag];
    bit [3:0] phases = '0;
    int key = tag;
    phases[stored_phase[b][tag]] = 1'b1;
    while (stored_epoch[b].prev(key) && stored_epoch[b][key] == epoch)
      phases[stored_phase[b][key]] = 1'b1;
    key = tag;
    while (stored_epoch[b].next(key) && stored_epoch[b][key] == epoch && key - tag <= 3)
      phases[stored_phase[b][key]] = 1'b1;
    return phases == 4'hF;
  endfunction

  // The loops' rule on the lists of the last grid search: the latest taps
  // within ALIAS_REACH of the latest one form the group, which must lie at
  // least S - G after the latest other tap, and the trial moves from the
  // group's span offset. Which branches pass the lock threshold is not known
  // here, so with two branches any set of branches with taps may give it.
  function void check_alias_rule(vb_unit_job job);
    string seen;
    alias_rules_checked++;
    if (!alias_armed(job, 1'b0, seen))
      mismatch(JOB_TAPEST, $sformatf(
               "%s: trial vector from span offset %0d, which no armed list gives:%s",
               job.describe(),
               job.alias_from,
               seen
               ));
  endfunction

  // With any_from set, whether the list is armed at all
  function bit alias_armed(vb_unit_job job, bit any_from, output string seen);
    localparam int ALIAS_REACH = 15;
    int size = vb_tapest_model::size_of(job.mode);
    int span = vb_tapest_model::grid_span(job.mode);
    int guard = size >> (5 - int'(last_guard));
    int start = int'(vb_tapest_model::wrap_tau(grid_tau_c[branch(job.path)])) - (span >> 1);
    bit fits = 1'b0;
    seen = "";
    for (int mask = 1; mask < (1 << branches); mask++) begin
      int positions[$];
      int latest;
      int group_start;
      int rest;
      int from;
      bit any_rest = 1'b0;
      bit empty = 1'b0;
      for (int b = 0; b < branches; b++) begin
        if (!mask[b]) continue;
        if (tapest[b].tap_delay.size() == 0) empty = 1'b1;
        foreach (tapest[b].tap_delay[t])
          positions.push_back(start + (tapest[b].tap_delay[t] - start % size + 2 * size) % size);
      end
      if (empty || positions.size() == 0) continue;
      latest = positions[0];
      foreach (positions[i]) if (positions[i] > latest) latest = positions[i];
      group_start = latest;
      foreach (positions[i]) begin
        if (positions[i] >= latest - ALIAS_REACH && positions[i] < group_start)
          group_start = positions[i];
        if (positions[i] < latest - ALIAS_REACH && (!any_rest || positions[i] > rest)) begin
          rest = positions[i];
          any_rest = 1'b1;
        end
      end
      from = group_start - start;
      seen = {seen, $sformatf(" branches %0d: e..l to %0d, group from %0d, rest %s, offset %0d;",
                              mask, latest, group_start, any_rest ? $sformatf("%0d", rest) : "none",
                              from)};
      if (any_rest && group_start - rest >= span - guard && (any_from || from == job.alias_from))
        fits = 1'b1;
    end
    return fits;
  endfunction

  // A grid write straight after the tap values of a searched symbol, from the
  // grid or from the symbol's own pilots, must not leave an armed list
  // untried. Only the one-branch build is checked, because the
  // lock-threshold choice of branches is not known here.
  function void check_no_trial(vb_unit_job job, int b);
    string seen;
    if (branches != 1 || !after_grid[b]) return;
    if (!(last_op[b] == 2 || (last_op[b] == 0 && one_dim_seen[b]))) return;
    alias_writes_checked++;
    if (alias_armed(job, 1'b1, seen))
      mismatch(JOB_TAPEST, $sformatf("%s: grid write without a trial on an armed list:%s",
                                     job.describe(), seen));
  endfunction

  function void run_alias(vb_unit_job job);
    bit wins;
    if (alias_due.size() == 0) begin
      mismatch(JOB_ALIAS, $sformatf("%s: trial result %0d without a trial and first pass",
                                    job.describe(), job.alias_wins));
      return;
    end
    wins = alias_due.pop_front();
    alias_results_checked++;
    if (wins) alias_wins_expected++;
    if (job.alias_wins != wins)
      mismatch(JOB_ALIAS, $sformatf("%s: trial result %0d, model %0d", job.describe(),
                                    job.alias_wins, wins));
  endfunction

  // The one-dimensional values replace those of the held list, taking its
  // delays in list order from the grid stream the job received. The list
  // keeps its exponent, so the values go back on the grid CIR's scale.
  function void run_pilot_ls(vb_unit_job job);
    int b = branch(job.path);
    int cir_exp;
    int size;
    int shift;
    int delays[$];
    if (fallback_open[b])
      mismatch(JOB_PILOT_LS, $sformatf(
               "%s: one-dimensional values after a search that fell back", job.describe()));
    if (!list_known[b]) begin
      unknown_jobs++;
      return;
    end
    tap_jobs++;
    one_dim_seen[b] = 1'b1;
    cir_exp = list_scale[b] - 1;
    if (job.tap_count != tapest[b].tap_delay.size() || job.exponent != cir_exp)
      mismatch(JOB_PILOT_LS, $sformatf(
               "%s: started with %0d taps at exponent %0d, model %0d taps at %0d",
               job.describe(),
               job.tap_count,
               job.exponent,
               tapest[b].tap_delay.size(),
               cir_exp
               ));
    size = vb_tapest_model::size_of(job.mode);
    shift = list_offset[b] - target_offset[b];
    foreach (tapest[b].tap_delay[t])
      delays.push_back(((tapest[b].tap_delay[t] + shift) % size + size) % size);
    // A symbol without a whole grid takes the values of the held list with
    // every sweep the job allows
    if (!stored_epoch[b].exists(interp_tag[b]) || !whole_grid(b, interp_tag[b])) begin
      held_jobs++;
      if (shift % size != 0) held_retimed++;
      if (job.sweeps != 12)
        mismatch(JOB_PILOT_LS, $sformatf(
                 "%s: %0d sweeps on a held list for tag %0d without a whole grid, 12 expected",
                 job.describe(), job.sweeps, interp_tag[b]));
    end
    pilot_ls.run(job.mode, job.sweeps, cir_exp, delays, job.grid);
    foreach (pilot_ls.value_index[n])
      tapest[b].tap_value[pilot_ls.value_index[n]] = pilot_ls.value_written[n];

    if (job.pilot_count != pilot_ls.pilot_count)
      mismatch(JOB_PILOT_LS, $sformatf(
               "%s: %0d pilots, model %0d", job.describe(), job.pilot_count, pilot_ls.pilot_count));
    if (job.value_index.size() != pilot_ls.value_index.size()) begin
      mismatch(JOB_PILOT_LS, $sformatf(
               "%s: %0d values written, model %0d",
               job.describe(),
               job.value_index.size(),
               pilot_ls.value_index.size()
               ));
      return;
    end
    foreach (job.value_index[n]) begin
      if (job.value_index[n] != pilot_ls.value_index[n] ||
          job.value_written[n] !== pilot_ls.value_written[n]) begin
        mismatch(JOB_PILOT_LS, $sformatf(
                 "%s: write %0d is (%0d, %0d) at index %0d, model (%0d, %0d) at %0d",
                 job.describe(),
                 n,
                 job.value_written[n].re,
                 job.value_written[n].im,
                 job.value_index[n],
                 pilot_ls.value_written[n].re,
                 pilot_ls.value_written[n].im,
                 pilot_ls.value_index[n]
                 ));
        return;
      end
    end
  endfunction

  // The decision-directed job against the first pass it took its carriers
  // from: the stream itself, then every word written on every branch
  function void run_dd();
    vb_unit_job job = dd_pending;
    int size;
    bit bad = 1'b0;
    if (job == null || !first_ready) return;
    dd_pending = null;
    first_ready = 1'b0;
    size = (job.mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    if (job.stream_kinds.size() != first_kinds.size()) begin
      mismatch(JOB_DD, $sformatf(
               "%s: %0d carriers in the first-pass stream, model %0d",
               job.describe(),
               job.stream_kinds.size(),
               first_kinds.size()
               ));
      return;
    end
    foreach (first_kinds[k]) begin
      if (bad) break;
      if (job.stream_kinds[k] != first_kinds[k] || job.stream_decisions[k] !== first_outputs[k])
        bad = 1'b1;
      for (int b = 0; b < branches; b++)
      if (job.carriers[b][k] !== first_y[b][k] || job.stream_h[b][k] !== first_h[b][k]) bad = 1'b1;
      if (bad)
        mismatch(JOB_DD, $sformatf(
                 "%s: first-pass carrier %0d kind %0d decision %h H0 (%0d, %0d), model kind %0d decision %h H0 (%0d, %0d)",
                 job.describe(),
                 k,
                 job.stream_kinds[k],
                 job.stream_decisions[k],
                 job.stream_h[0][k].re,
                 job.stream_h[0][k].im,
                 first_kinds[k],
                 first_outputs[k],
                 first_h[0][k].re,
                 first_h[0][k].im
                 ));
    end
    if (bad) return;
    dd_jobs++;
    dd.run(job.mode, job.constellation, job.rel_min, tables, first_kinds, first_outputs, first_y,
           first_h, branches);
    for (int b = 0; b < branches; b++) begin
      int set = int'(job.set[b]);
      image[b][set] = dd.image[b];
      image_scale[b][set] = 0;
      image_written[b][set] = 1'b1;
      spectrum_written[b][set] = 1'b0;
      if (job.memory[b].size() != size) begin
        mismatch(JOB_DD, $sformatf(
                 "%s: branch %0d wrote %0d words, %0d expected",
                 job.describe(),
                 b,
                 job.memory[b].size(),
                 size
                 ));
        continue;
      end
      foreach (dd.image[b][n]) begin
        if (job.memory[b][n] !== dd.image[b][n]) begin
          mismatch(JOB_DD, $sformatf(
                   "%s: branch %0d bin %0d written (%0d, %0d), model (%0d, %0d)",
                   job.describe(),
                   b,
                   n,
                   job.memory[b][n].re,
                   job.memory[b][n].im,
                   dd.image[b][n].re,
                   dd.image[b][n].im
                   ));
          break;
        end
      end
    end
  endfunction

  // Each part goes through a variable of its own width, because Verilator
  // 5.052 prints a struct field of an array element with unmasked upper bits
  function void record_carriers(cplx18_t values[]);
    cplx18_t value;
    logic signed [MANT_W-1:0] re;
    logic signed [MANT_W-1:0] im;
    foreach (values[k]) begin
      value = values[k];
      re = value.re;
      im = value.im;
      $fwrite(record_fd, " %0d %0d", int'(re), int'(im));
    end
    $fwrite(record_fd, "\n");
  endfunction

  // Compares one output symbol with the next expected one; returns 0 and
  // reports the first difference on a mismatch
  function bit compare(logic [31:0] user, logic [31:0] data[$], ref string report);
    vb_model_symbol symbol;
    if (expected.size() == 0) begin
      report = "no symbol expected";
      return 1'b0;
    end
    symbol = expected.pop_front();
    if (user !== symbol.user) begin
      report = $sformatf("tuser 0x%08h, model 0x%08h", user, symbol.user);
      return 1'b0;
    end
    if (data.size() != symbol.data.size()) begin
      report = $sformatf("%0d carriers, model %0d", data.size(), symbol.data.size());
      return 1'b0;
    end
    foreach (data[c]) begin
      if (data[c] !== symbol.data[c]) begin
        report = $sformatf(
            "data carrier %0d is I %0d Q %0d rel %0d, model I %0d Q %0d rel %0d",
            c,
            $signed(
                data[c][11:0]
            ),
            $signed(
                data[c][23:12]
            ),
            data[c][31:24],
            $signed(
                symbol.data[c][11:0]
            ),
            $signed(
                symbol.data[c][23:12]
            ),
            symbol.data[c][31:24]
        );
        return 1'b0;
      end
    end
    report = "";
    return 1'b1;
  endfunction

  function string summary();
    string text = "";
    vb_job_kind_e kind;
    text = $sformatf(
        "searches checked for the fallback %0d, %0d fell back, %0d kept beyond the own-pilot reach, %0d output symbols with one; %0d grid searches checked for a whole grid; %0d own-pilot value jobs on a held list without a whole grid, %0d of them re-timed; ",
        fallback_checked,
        fallback_searches,
        fallback_kept,
        fallback_symbols,
        whole_checked,
        held_jobs,
        held_retimed
    );
    foreach (checked[kind])
    text = {
      text, $sformatf("%s %0d jobs, %0d mismatched; ", kind.name(), checked[kind], mismatches[kind])
    };
    text = {
      text,
      $sformatf(
          "corrected samples %0d, %0d mismatched; windows as runs of them %0d, %0d not; transform read by extraction %0d jobs, %0d mismatched; %0d transform-memory responses without a read, %0d pilots stored late; ",
          vb_probes::corrected_checked,
          vb_probes::corrected_mismatches,
          windows_checked,
          window_mismatches,
          spectrum_checked,
          spectrum_mismatches,
          vb_read_tracker::unmatched,
          vb_probes::late
      )
    };
    text = {
      text,
      $sformatf(
          "data delay %0d symbols, %0d mismatched; estimate read %0d symbols, %0d mismatched; estimate exponent %0d reads, %0d mismatched; %0d set transforms, %0d tap jobs and %0d decision-directed jobs predicted, %0d jobs on unknown sets; %0d grid values not predicted; one-dimensional pilot invariant %0d symbols, %0d violated",
          delay_checked,
          delay_mismatches,
          estimate_checked,
          estimate_mismatches,
          exponent_checked,
          exponent_mismatches,
          set_transforms,
          tap_jobs,
          dd_jobs,
          unknown_jobs,
          unknown_grid,
          invariant_checked,
          invariant_violations
      )
    };
    text = {
      text,
      $sformatf(
          "; alias rule at %0d trial writes and %0d grid writes, %0d trial results, %0d trials without a result",
          alias_rules_checked,
          alias_writes_checked,
          alias_results_checked,
          alias_dropped
      )
    };
    return text;
  endfunction

  function int errors();
    int total = delay_mismatches + estimate_mismatches + vb_read_tracker::unmatched + vb_probes::late +
        spectrum_mismatches + window_mismatches + int'(vb_probes::corrected_mismatches) +
        invariant_violations + exponent_mismatches;
    foreach (mismatches[kind]) total += mismatches[kind];
    return total;
  endfunction
endclass
