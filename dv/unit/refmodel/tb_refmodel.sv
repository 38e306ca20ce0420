// Reference-model arithmetic against values computed in Python from the specification
module tb_refmodel;
  import vb_pkg::*;
  import vb_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic clk;
  int   cycles;

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  // The checks live in a class so that each stays a function of its own in the C++ model,
  // which keeps the build time of this testbench down.
  class refmodel_checks;
    int errors;
    int checks;
    string scope = "";

    function int open_count(string name, output int fd);
      int count;
      fd = $fopen(name, "r");
      if (fd == 0) $fatal(1, "missing %s", name);
      if ($fscanf(fd, "%d", count) != 1 || count < 1) $fatal(1, "%s: no count", name);
      return count;
    endfunction

    function void expect_equal(string what, longint got, longint expected);
      checks++;
      if (got != expected) begin
        errors++;
        if (errors < 20) begin
          $display("MISMATCH %s, %s: model %0d, expected %0d", scope, what, got, expected);
        end
      end
    endfunction

    function void check_normalize();
      int fd;
      int count;
      int re, im, exponent, ref_scale, out_re, out_im, saturated;
      bit carrier_saturated;
      cplx18_t mantissa;
      cplx18_t result;
      count = open_count("normalize.txt", fd);
      for (int n = 0; n < count; n++) begin
        scope = $sformatf("normalize %0d", n);
        if ($fscanf(
                fd, "%d %d %d %d %d %d %d", re, im, exponent, ref_scale, out_re, out_im, saturated
            ) != 7)
          $fatal(1, "normalize.txt line %0d", n);
        mantissa.re = MANT_W'(re);
        mantissa.im = MANT_W'(im);
        result = vb_numeric::normalize(mantissa, exponent, ref_scale, carrier_saturated);
        expect_equal("normalize re", longint'(result.re), out_re);
        expect_equal("normalize im", longint'(result.im), out_im);
        expect_equal("normalize saturated", carrier_saturated, saturated);
      end
      $fclose(fd);
    endfunction

    function void check_pilot_ls();
      int fd;
      int count;
      int re, im, reference_bit, out_re, out_im, saturated;
      int saturations;
      cplx18_t received;
      cplx18_t result;
      count = open_count("pilot_ls.txt", fd);
      for (int n = 0; n < count; n++) begin
        scope = $sformatf("pilot ls %0d", n);
        if ($fscanf(fd, "%d %d %d %d %d %d", re, im, reference_bit, out_re, out_im, saturated) != 6)
          $fatal(1, "pilot_ls.txt line %0d", n);
        received.re = MANT_W'(re);
        received.im = MANT_W'(im);
        saturations = 0;
        result = vb_numeric::pilot_ls(received, 1'(reference_bit), saturations);
        expect_equal("pilot LS re", longint'(result.re), out_re);
        expect_equal("pilot LS im", longint'(result.im), out_im);
        expect_equal("pilot LS saturations", saturations, saturated);
      end
      $fclose(fd);
    endfunction

    function void check_carrier_maps(vb_tables tables);
      vb_carrier_map map;
      int fd;
      int count;
      int carrier, kind, bin;
      int data[$];
      int data_seen;
      for (int mode = 0; mode < 2; mode++) begin
        map = new(fft_mode_e'(mode), tables.continual, tables.tps);
        for (int phase = 0; phase < SP_PHASES; phase++) begin
          count = open_count($sformatf("map_%s_%0d.txt", mode ? "8k" : "2k", phase), fd);
          expect_equal("carrier count", map.carrier_count, count);
          map.data_carriers(phase, data);
          expect_equal("data carrier count", data.size(), map.data_count());
          data_seen = 0;
          for (int n = 0; n < count; n++) begin
            scope = $sformatf("carrier map, mode %0d phase %0d carrier %0d", mode, phase, n);
            if ($fscanf(fd, "%d %d %d", carrier, kind, bin) != 3) $fatal(1, "map line %0d", n);
            expect_equal("mode phase carrier kind", int'(map.kind(carrier, phase)), kind);
            expect_equal("carrier bin", map.bin_of(carrier), bin);
            expect_equal("bin carrier", map.carrier_of_bin(bin), carrier);
            if (kind == int'(CARRIER_DATA)) begin
              expect_equal("data carrier", data[data_seen], carrier);
              data_seen++;
            end
          end
          $fclose(fd);
          expect_equal("data carriers in the map", data_seen, data.size());
        end
      end
    endfunction

    function void check_sign_words(vb_tables tables);
      int fd;
      int count;
      logic [31:0] word;
      count = open_count("sign_words.txt", fd);
      expect_equal("sign words", count, TBL_SIGN_WORDS);
      for (int n = 0; n < count; n++) begin
        scope = $sformatf("sign words %0d", n);
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "sign_words.txt line %0d", n);
        expect_equal("sign word", tables.sign_word(n), word);
      end
      $fclose(fd);
    endfunction

    function void check_packing();
      int fd;
      int count;
      int i, q, reliability, tag, sync, sym, frame, last;
      logic [31:0] data, user;
      vb_out_beat beat;
      vb_out_beat decoded;
      count = open_count("pack.txt", fd);
      for (int n = 0; n < count; n++) begin
        scope = $sformatf("packing %0d", n);
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %h %h",
                i,
                q,
                reliability,
                tag,
                sync,
                sym,
                frame,
                last,
                data,
                user
            ) != 10)
          $fatal(1, "pack.txt line %0d", n);
        beat = new();
        beat.i = OUT_W'(i);
        beat.q = OUT_W'(q);
        beat.reliability = REL_W'(reliability);
        beat.tag = TAG_W'(tag);
        beat.frame_sync = 1'(sync);
        beat.sym_in_frame = SYM_IN_FRAME_W'(sym);
        beat.frame_cnt = FRAME_CNT_W'(frame);
        expect_equal("tdata", beat.tdata(), data);
        expect_equal("tuser", beat.tuser(), user);
        decoded = new();
        decoded.unpack(data, user, 1'(last));
        expect_equal("unpacked I", longint'(decoded.i), i);
        expect_equal("unpacked Q", longint'(decoded.q), q);
        expect_equal("unpacked symbol", decoded.sym_in_frame, sym);
        expect_equal("unpacked frame", decoded.frame_cnt, frame);
      end
      $fclose(fd);
    endfunction

    function void check_tps();
      int fd;
      int count;
      string text;
      logic [31:0] words[3];
      int match;
      bit bits[SYMBOLS_PER_FRAME];
      count = open_count("tps.txt", fd);
      for (int n = 0; n < count; n++) begin
        scope = $sformatf("tps %0d", n);
        if ($fscanf(fd, "%s %h %h %h %d", text, words[0], words[1], words[2], match) != 5)
          $fatal(1, "tps.txt line %0d", n);
        foreach (bits[s]) bits[s] = (text[s] == "1");
        for (int w = 0; w < 3; w++) begin
          expect_equal("TPS frame word", vb_tps_model::register_word(bits, w), words[w]);
        end
        expect_equal("TPS frame sync", vb_tps_model::sync_match(bits, 16'h35EE), match);
      end
      $fclose(fd);
    endfunction

    // Pilot-unit model against the NumPy model of the pilot chapter
    function void check_pilot_jobs(vb_tables tables);
      vb_pilot_model model;
      int fd;
      int count;
      string kind;
      int mode, exponent, ref_scale, win, desc_phase, cpe, ext_phase;
      int size;
      int re, im;
      longint expected[38];
      longint got[38];
      int saturated, grid_saturated, data_count, pilot_count;
      int grid, scattered, continual;
      cplx18_t spectrum[];
      cplx18_t data[];
      grid_pilot_t pilots[$];
      int sat_count;
      model = new(tables);
      count = open_count("pilot_jobs.txt", fd);
      for (int job = 0; job < count; job++) begin
        scope = $sformatf("pilot jobs %0d", job);
        if ($fscanf(
                fd,
                "%s %d %d %d %d %d %d %d",
                kind,
                mode,
                exponent,
                ref_scale,
                win,
                desc_phase,
                cpe,
                ext_phase
            ) != 8)
          $fatal(1, "pilot_jobs.txt: job %0d header", job);
        size = (mode == 1) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
        spectrum = new[size];
        foreach (spectrum[b]) begin
          void'($fscanf(fd, "%d %d", re, im));
          spectrum[b].re = MANT_W'(re);
          spectrum[b].im = MANT_W'(im);
        end

        if (kind == "measure") begin
          foreach (expected[n]) void'($fscanf(fd, "%d", expected[n]));
          model.measure(fft_mode_e'(mode), win, desc_phase, exponent, ref_scale, spectrum);
          foreach (model.energy[p]) got[p] = model.energy[p] & 'hFFFF_FFFF;
          got[4]  = model.phase_best;
          got[5]  = model.phase_mismatch;
          got[6]  = model.cpe_re;
          got[7]  = model.cpe_im;
          got[8]  = model.slope_re;
          got[9]  = model.slope_im;
          got[10] = model.tps_metric;
          got[11] = model.quality;
          foreach (model.cfo_metric[j]) got[12+j] = model.cfo_metric[j];
          got[29] = model.prev_valid;
          foreach (model.coherent_re[p]) begin
            got[30+2*p] = model.coherent_re[p];
            got[31+2*p] = model.coherent_im[p];
          end
          expect_equal("pilot job prev_valid", got[29], expected[29]);
          for (int n = 0; n < 6; n++) begin
            expect_equal("pilot job energy result", got[n], expected[n]);
          end
          for (int n = 30; n < 38; n++) begin
            expect_equal("pilot job coherent correlation", got[n], expected[n]);
          end
          if (expected[29] != 0) begin
            for (int n = 6; n < 29; n++) begin
              expect_equal("pilot job differential result", got[n], expected[n]);
            end
          end
        end else begin
          void'($fscanf(fd, "%d %d %d %d", saturated, grid_saturated, data_count, pilot_count));
          model.extract(fft_mode_e'(mode), ext_phase, cpe, exponent, ref_scale, spectrum, data,
                        pilots, sat_count);
          expect_equal("pilot job saturations", sat_count, saturated);
          expect_equal("pilot job grid saturations", model.grid_sat_count, grid_saturated);
          expect_equal("pilot job carriers", data.size(), data_count);
          expect_equal("pilot job pilots", pilots.size(), pilot_count);
          for (int k = 0; k < data_count; k++) begin
            void'($fscanf(fd, "%d %d", re, im));
            if (k < data.size()) begin
              expect_equal("pilot job carrier re", data[k].re, re);
              expect_equal("pilot job carrier im", data[k].im, im);
            end
          end
          for (int n = 0; n < pilot_count; n++) begin
            void'($fscanf(fd, "%d %d %d %d %d", grid, scattered, continual, re, im));
            if (n < pilots.size()) begin
              expect_equal("pilot job pilot", {
                           pilots[n].grid, pilots[n].scattered, pilots[n].continual}, {
                           GRID_W'(grid), 1'(scattered), 1'(continual)});
              expect_equal("pilot job pilot re", pilots[n].value.re, re);
              expect_equal("pilot job pilot im", pilots[n].value.im, im);
            end
          end
        end
      end
      $fclose(fd);
    endfunction

    function longint read_wide(int fd);
      logic [63:0] value;
      if ($fscanf(fd, "%h", value) != 1) $fatal(1, "phase_decisions.txt: %s", scope);
      return longint'(value);
    endfunction

    // Loops' phase decision against the Python decision
    function void check_phase_decisions();
      int fd;
      int count;
      longint energy[SP_PHASES];
      longint coherent_re[SP_PHASES];
      longint coherent_im[SP_PHASES];
      int phase;
      bit clear;
      bit coherent_clear;
      int expected_phase;
      int expected_clear;
      int expected_coherent;
      int tracking;
      int expected_class;
      count = open_count("phase_decisions.txt", fd);
      for (int n = 0; n < count; n++) begin
        scope = $sformatf("phase decision %0d", n);
        foreach (energy[p]) energy[p] = read_wide(fd);
        foreach (coherent_re[p]) begin
          coherent_re[p] = read_wide(fd);
          coherent_im[p] = read_wide(fd);
        end
        if ($fscanf(
                fd,
                "%d %d %d %d %d",
                tracking,
                expected_class,
                expected_phase,
                expected_clear,
                expected_coherent
            ) != 5)
          $fatal(1, "phase_decisions.txt: case %0d", n);
        vb_phase_model::decide_expected(energy, coherent_re, coherent_im, tracking[0],
                                        expected_class, phase, clear, coherent_clear);
        expect_equal("phase", phase, expected_phase);
        expect_equal("phase clear", clear, expected_clear);
        expect_equal("coherent clear", coherent_clear, expected_coherent);
      end
      $fclose(fd);
    endfunction

    // Equalizer model against the NumPy model of the equalizer chapter
    function void check_eq_jobs(vb_tables tables);
      vb_eq_model models[3];
      vb_carrier_map map;
      int fd;
      int count;
      int branches, mode, phase, constellation, final_pass, avg_shift, clear;
      int h_re, h_im, y_re, y_im;
      int outputs, mer, carrier, last;
      logic [31:0] tdata;
      cplx18_t h[MAX_BRANCHES][];
      cplx18_t y[MAX_BRANCHES][];
      models[1] = new(1);
      models[2] = new(2);
      count = open_count("eq_jobs.txt", fd);
      for (int job = 0; job < count; job++) begin
        scope = $sformatf("eq jobs %0d", job);
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d",
                branches,
                mode,
                phase,
                constellation,
                final_pass,
                avg_shift,
                clear
            ) != 7)
          $fatal(1, "eq_jobs.txt: job %0d header", job);
        map = new(fft_mode_e'(mode), tables.continual, tables.tps);
        for (int b = 0; b < MAX_BRANCHES; b++) begin
          h[b] = new[map.carrier_count];
          y[b] = new[map.carrier_count];
        end
        for (int b = 0; b < branches; b++) begin
          for (int k = 0; k < map.carrier_count; k++) begin
            void'($fscanf(fd, "%d %d %d %d", h_re, h_im, y_re, y_im));
            h[b][k] = {MANT_W'(h_im), MANT_W'(h_re)};
            y[b][k] = {MANT_W'(y_im), MANT_W'(y_re)};
          end
        end
        if (clear != 0) models[branches].clear();
        models[branches].equalize(map, phase, constellation, 1'(final_pass), avg_shift, h, y);
        void'($fscanf(fd, "%d %d", outputs, mer));
        expect_equal("eq job carriers", models[branches].outputs.size(), outputs);
        if (final_pass != 0) expect_equal("eq job MER", models[branches].mer, mer);
        for (int n = 0; n < outputs; n++) begin
          void'($fscanf(fd, "%h %d %d", tdata, carrier, last));
          if (n < models[branches].outputs.size()) begin
            expect_equal("eq job carrier word", models[branches].outputs[n], tdata);
            expect_equal("eq job carrier index", models[branches].carriers[n], carrier);
            // A first pass marks the last active carrier, a final pass the last data carrier
            expect_equal("eq job carrier last",
                         (n == ((final_pass != 0) ? map.data_count() : map.carrier_count) - 1),
                         last);
          end
        end
      end
      $fclose(fd);
    endfunction

    // Double-precision transform, inverse without the 1/N of NumPy's ifft
    function void float_transform(inout real re[], inout real im[], input bit inverse);
      vb_tb_pkg::vb_fft_model::transform(re, im, inverse);
      if (inverse) begin
        foreach (re[n]) begin
          re[n] = re[n] * re.size();
          im[n] = im[n] * re.size();
        end
      end
    endfunction

    // Transform model against the NumPy fixed-point model of the FFT chapter, and against
    // floating point for the signal-to-noise of the block floating point
    function void check_fft_jobs();
      vb_fft_fx_model model;
      int fd;
      int count;
      int log2_points, inverse, exponent;
      longint re[];
      longint im[];
      longint value_re, value_im;
      int  points;
      real signal;
      real noise;
      real float_re[];
      real float_im[];
      real scaled;
      model = new();
      count = open_count("fft_jobs.txt", fd);
      for (int job = 0; job < count; job++) begin
        scope = $sformatf("fft jobs %0d", job);
        if ($fscanf(fd, "%d %d", log2_points, inverse) != 2)
          $fatal(1, "fft_jobs.txt: job %0d", job);
        points = 1 << log2_points;
        re = new[points];
        im = new[points];
        float_re = new[points];
        float_im = new[points];
        foreach (re[n]) begin
          void'($fscanf(fd, "%d %d", re[n], im[n]));
          float_re[n] = real'(re[n]);
          float_im[n] = real'(im[n]);
        end
        model.transform(re, im, log2_points, 1'(inverse));
        void'($fscanf(fd, "%d", exponent));
        expect_equal("fft job exponent", model.exponent, exponent);
        for (int n = 0; n < points; n++) begin
          void'($fscanf(fd, "%d %d", value_re, value_im));
          expect_equal("fft job bin re", model.result_re[n], value_re);
          expect_equal("fft job bin im", model.result_im[n], value_im);
        end

        // sanity bound, the specification's SQNR target is measured by the FFT unit
        float_transform(float_re, float_im, 1'(inverse));
        signal = 0.0;
        noise  = 0.0;
        for (int n = 0; n < points; n++) begin
          scaled = 2.0 ** model.exponent;
          signal += float_re[n] ** 2 + float_im[n] ** 2;
          noise += (real'(model.result_re[n]) * scaled - float_re[n]) ** 2 +
              (real'(model.result_im[n]) * scaled - float_im[n]) ** 2;
        end
        checks++;
        if (signal > 0.0) begin
          $display("fft job %0d: exponent %0d, SQNR %.2f dB against double precision", job,
                   model.exponent, 10.0 * $log10(signal / noise));
        end
        if (signal > 0.0 && 10.0 * $log10(signal / noise) < 55.0) begin
          errors++;
          $display("MISMATCH fft job %0d: SQNR %f dB", job, 10.0 * $log10(signal / noise));
        end
      end
      $fclose(fd);
    endfunction

    // Pilot-store model against the NumPy model of the time-interpolation chapter
    function void check_tint_jobs(vb_tables tables);
      vb_tint_model model;
      int fd;
      int count;
      string operation;
      int mode, tag, epoch, phase, win, est, items;
      int grid, first, second, re, im;
      sym_desc_t desc;
      grid_pilot_t pilots[$];
      grid_pilot_t pilot;
      grid_value_t values[$];
      bit known[$];
      model = new();
      count = open_count("tint_jobs.txt", fd);
      for (int op = 0; op < count; op++) begin
        scope = $sformatf("tint jobs %0d", op);
        void'($fscanf(fd, "%s", operation));
        if (operation == "reset") begin
          model.reset();
          continue;
        end
        if ($fscanf(fd, "%d %d %d %d %d %d %d", mode, tag, epoch, phase, win, est, items) != 7)
          $fatal(1, "tint_jobs.txt: operation %0d", op);
        desc = '0;
        desc.mode = fft_mode_e'(mode);
        desc.tag = TAG_W'(tag);
        desc.epoch = EPOCH_W'(epoch);
        desc.pilot_phase = 2'(phase);
        desc.win_offset = FFT_LOG2_MAX'(win);
        if (operation == "store") begin
          pilots.delete();
          for (int n = 0; n < items; n++) begin
            void'($fscanf(fd, "%d %d %d %d %d", grid, first, second, re, im));
            pilot.grid = GRID_W'(grid);
            pilot.scattered = 1'(first);
            pilot.continual = 1'(second);
            pilot.value = {MANT_W'(im), MANT_W'(re)};
            pilots.push_back(pilot);
          end
          model.store(desc, pilots);
        end else begin
          model.interpolate(desc, est_mode_e'(est), tables.continual, values, known);
          expect_equal("tint operation values", values.size(), items);
          for (int n = 0; n < items; n++) begin
            void'($fscanf(fd, "%d %d %d %d %d", grid, first, second, re, im));
            if (n >= values.size()) continue;
            expect_equal("tint operation grid known", known[n], 1);
            expect_equal("tint operation grid", {
                         values[n].grid, values[n].own_pilot, values[n].valid}, {
                         GRID_W'(grid), 1'(first), 1'(second)});
            expect_equal("tint operation grid re", values[n].value.re, re);
            expect_equal("tint operation grid im", values[n].value.im, im);
          end
        end
      end
      $fclose(fd);
    endfunction

    // Frequency-interpolation model against the NumPy model of its chapter
    function void check_fint_jobs();
      vb_fint_model model;
      vb_fint_model apb_model;
      logic [31:0] apb_words[$];
      int fd;
      int count;
      int mode, est, phase, tau_c, grids;
      int own, valid, re, im;
      logic [31:0] words[$];
      logic [31:0] word;
      grid_value_t grid[$];
      grid_value_t value;
      model = new();
      apb_model = new();
      count = open_count("fint_jobs.txt", fd);
      for (int job = 0; job < count; job++) begin
        scope = $sformatf("fint jobs %0d", job);
        if ($fscanf(fd, "%d %d %d %d %d", mode, est, phase, tau_c, grids) != 5)
          $fatal(1, "fint_jobs.txt: job %0d", job);
        words.delete();
        for (int n = 0; n < 2 * vb_fint_model::COEF_ROWS; n++) begin
          void'($fscanf(fd, "%h", word));
          words.push_back(word);
        end
        model.load_coefficients(words);

        // the same rows through the APB layout, one coefficient per word
        apb_words.delete();
        foreach (words[w]) begin
          apb_words.push_back(32'(words[w][15:0]));
          apb_words.push_back(32'(words[w][31:16]));
        end
        apb_model.load_apb_words(apb_words);
        foreach (model.coef[r, t])
        expect_equal("coefficient through APB words", apb_model.coef[r][t], model.coef[r][t]);
        grid.delete();
        for (int g = 0; g < grids; g++) begin
          void'($fscanf(fd, "%d %d %d %d", own, valid, re, im));
          value.grid = GRID_W'(g);
          value.own_pilot = 1'(own);
          value.valid = 1'(valid);
          value.value = {MANT_W'(im), MANT_W'(re)};
          grid.push_back(value);
        end
        model.interpolate(fft_mode_e'(mode), est_mode_e'(est), phase, tau_c, grid);
        foreach (model.image[b]) begin
          void'($fscanf(fd, "%d %d", re, im));
          expect_equal("fint job bin re", model.image[b].re, re);
          expect_equal("fint job bin im", model.image[b].im, im);
        end
      end
      $fclose(fd);
    endfunction

    // Front-end model against the NumPy model of the ingress testbench
    function void check_ingress_jobs();
      vb_ingress_model model;
      int fd;
      int count;
      int cfo, inputs, outputs, re, im;
      longint  sfo;
      cplx12_t sample;
      cplx12_t produced[$];
      model = new();
      count = open_count("ingress_jobs.txt", fd);
      for (int job = 0; job < count; job++) begin
        scope = $sformatf("ingress jobs %0d", job);
        if ($fscanf(fd, "%d %d %d %d", cfo, sfo, inputs, outputs) != 4)
          $fatal(1, "ingress_jobs.txt: job %0d", job);
        model.reset();
        produced.delete();
        for (int n = 0; n < inputs; n++) begin
          void'($fscanf(fd, "%d %d", re, im));
          sample.re = SAMPLE_W'(re);
          sample.im = SAMPLE_W'(im);
          model.push(sample, cfo, sfo, produced);
        end
        expect_equal("ingress job outputs", produced.size(), outputs);
        for (int n = 0; n < outputs; n++) begin
          void'($fscanf(fd, "%d %d", re, im));
          if (n >= produced.size()) continue;
          expect_equal("ingress job sample re", produced[n].re, re);
          expect_equal("ingress job sample im", produced[n].im, im);
        end
      end
      $fclose(fd);
    endfunction

    // Cubic Lagrange rows of the frequency-interpolation chapter, written by gen.py
    function void lagrange_words(output logic [31:0] words[$]);
      int fd;
      logic [31:0] word;
      words.delete();
      fd = $fopen("lagrange_words.txt", "r");
      if (fd == 0) $fatal(1, "missing lagrange_words.txt");
      while ($fscanf(fd, "%h", word) == 1) words.push_back(word);
      $fclose(fd);
      if (words.size() != 2 * vb_fint_model::COEF_ROWS)
        $fatal(1, "lagrange_words.txt: %0d words", words.size());
    endfunction

    // The units chained on a transmitted 2K signal: transform, pilot extraction, pilot store,
    // frequency interpolation and equalizer, with the loop decisions fixed (no offsets, fixed
    // window, tap search off). The output must give back the transmitted points. The echo at
    // 240 samples sits 120 samples off the centring delay, so a centring rotation of the wrong
    // sign puts it outside the grid's span and the check fails (about 9 dB instead of 32 dB).
    function void check_chain(vb_tables tables);
      localparam int SYMBOLS = 10;
      localparam int BACKOFF = 16;
      localparam int TAU_C = 136;
      vb_tb_pkg::vb_tx tx;
      vb_tb_pkg::vb_channel channel;
      vb_tb_pkg::vb_source source;
      vb_fft_fx_model fft;
      vb_pilot_model pilot;
      vb_tint_model tint;
      vb_fint_model fint;
      vb_eq_model eq;
      vb_carrier_map map;
      logic [31:0] words[$];
      longint window_re[];
      longint window_im[];
      cplx18_t spectrum[];
      cplx18_t data[];
      cplx18_t delayed[$][];
      grid_pilot_t pilots[$];
      grid_value_t grid[$];
      bit known[$];
      cplx18_t h[MAX_BRANCHES][];
      cplx18_t y[MAX_BRANCHES][];
      sym_desc_t desc;
      int sat_count;
      int start;
      int wrong;
      real expected_i;
      real expected_q;
      real signal;
      real noise;
      longint decided;

      tx = new();
      tx.mode = MODE_2K;
      tx.guard = GUARD_1_4;
      tx.constellation = CONST_64QAM;
      tx.first_symbol = 0;
      tx.pattern_data = 1'b1;
      tx.pattern_seed = 1234;
      tx.configure();
      channel = new();
      channel.delays = '{0, 5, 240};
      channel.gain_re = '{0.8, 0.0, -0.25};
      channel.gain_im = '{0.1, 0.35, 0.1};
      channel.angles = new[3];
      channel.phases = new[3];
      channel.adc_gain = 16384.0;
      source = new(tx, channel);
      source.run(SYMBOLS);

      fft   = new();
      pilot = new(tables);
      tint  = new();
      fint  = new();
      lagrange_words(words);
      fint.load_coefficients(words);
      eq = new(1);
      map = new(MODE_2K, tables.continual, tables.tps);
      spectrum = new[tx.fft_size];
      window_re = new[tx.fft_size];
      window_im = new[tx.fft_size];

      for (int n = 0; n < SYMBOLS; n++) begin
        start = n * (tx.fft_size + tx.guard_length) + tx.guard_length - BACKOFF;
        foreach (window_re[t]) begin
          window_re[t] = source.samples[start+t].re;
          window_im[t] = source.samples[start+t].im;
        end
        fft.transform(window_re, window_im, FFT_LOG2_2K, 1'b0);
        foreach (spectrum[b]) spectrum[b] = {MANT_W'(fft.result_im[b]), MANT_W'(fft.result_re[b])};
        pilot.extract(MODE_2K, n % SP_PHASES, 0, fft.exponent, channel.ref_scale(), spectrum, data,
                      pilots, sat_count);
        delayed.push_back(data);
        desc = '0;
        desc.mode = MODE_2K;
        desc.tag = TAG_W'(n);
        desc.epoch = 1;
        desc.pilot_phase = 2'(n % SP_PHASES);
        tint.store(desc, pilots);
        if (n < 3) continue;

        // output symbol n - 3
        desc = tint.desc[(n+1)%4];
        tint.interpolate(desc, EST_2D, tables.continual, grid, known);
        fint.interpolate(MODE_2K, EST_2D, int'(desc.pilot_phase), TAU_C, grid);
        h[0] = new[map.carrier_count];
        foreach (h[0][k]) h[0][k] = fint.image[map.bin_of(k)];
        y[0] = delayed.pop_front();
        eq.equalize(map, int'(desc.pilot_phase), 2, 1'b1, 4, h, y);

        signal = 0.0;
        noise  = 0.0;
        wrong  = 0;
        foreach (eq.outputs[m]) begin
          expected_i = real'(source.truth[n-3].level_i[m]) * 512.0 / $sqrt(42.0);
          expected_q = real'(source.truth[n-3].level_q[m]) * 512.0 / $sqrt(42.0);
          signal += expected_i ** 2 + expected_q ** 2;
          noise += (real'(eq.outputs[m].i) - expected_i) ** 2;
          noise += (real'(eq.outputs[m].q) - expected_q) ** 2;
          decided = vb_eq_model::slice(longint'(eq.outputs[m].i), 2);
          if (decided != vb_eq_model::slice($rtoi($floor(expected_i + 0.5)), 2)) wrong++;
        end
        $display("chain: symbol %0d out, MER %.2f dB against the transmitted points", n - 3,
                 10.0 * $log10(signal / noise));
        $display("chain: symbol %0d, %0d wrong decisions, model MER %0d/16 dB", n - 3, wrong,
                 eq.mer);
        expect_equal("chain symbol data carriers", eq.outputs.size(),
                     source.truth[n-3].level_i.size());
        expect_equal("chain symbol wrong decisions", wrong, 0);
        checks++;
        if (10.0 * $log10(signal / noise) < 25.0) begin
          errors++;
          $display("MISMATCH chain symbol %0d: MER %f dB", n - 3, 10.0 * $log10(signal / noise));
        end
      end
    endfunction

    // Register model against examples worked from the register map
    function void check_registers();
      vb_reg_model regs;
      bit error;
      bit known;
      logic [31:0] data;
      regs = new(1);

      regs.access(1'b0, REG_ID, '0, '0, 1'b1, error, data, known);
      expect_equal("ID", data, ID_VALUE);
      regs.access(1'b0, REG_BUILD, '0, '0, 1'b1, error, data, known);
      expect_equal("BUILD", data, 32'h0030_2001);
      regs.access(1'b0, REG_VERSION, '0, '0, 1'b1, error, data, known);
      expect_equal("VERSION", data, 32'h0000_0100);
      regs.access(1'b1, REG_VERSION, '1, 4'hF, 1'b1, error, data, known);
      expect_equal("VERSION write error", error, 1);
      regs.access(1'b1, REG_ID, '1, 4'hF, 1'b1, error, data, known);
      expect_equal("ID write error", error, 1);
      regs.access(1'b0, 16'h0012, '0, '0, 1'b1, error, data, known);
      expect_equal("unaligned error", error, 1);
      regs.access(1'b0, 16'h000C, '0, '0, 1'b1, error, data, known);
      expect_equal("unmapped error", error, 1);
      expect_equal("unmapped data", data, 0);

      // limits and byte strobes
      regs.access(1'b1, REG_EST_CTRL, '1, 4'hF, 1'b0, error, data, known);
      regs.access(1'b0, REG_EST_CTRL, '0, '0, 1'b0, error, data, known);
      expect_equal("EST_CTRL at its limits", data, 32'h2000_3020);
      regs.access(1'b1, REG_EST_CTRL, 32'h0000_0005, 4'h1, 1'b0, error, data, known);
      regs.access(1'b0, REG_EST_CTRL, '0, '0, 1'b0, error, data, known);
      expect_equal("EST_CTRL byte write", data, 32'h2000_3005);
      regs.access(1'b1, REG_DD_CTRL, 32'h0000_0042, 4'hF, 1'b0, error, data, known);
      regs.access(1'b0, REG_DD_CTRL, '0, '0, 1'b0, error, data, known);
      expect_equal("DD_CTRL sweeps of 0", data, 32'h0000_0142);
      regs.access(1'b1, REG_ACQ_CTRL, 32'h0000_120F, 4'hF, 1'b0, error, data, known);
      regs.access(1'b0, REG_ACQ_CTRL, '0, '0, 1'b0, error, data, known);
      expect_equal("ACQ_CTRL range", data, 32'h0000_1208);
      regs.access(1'b1, REG_TABLE_SIZE, 32'hFFFF_FFFF, 4'hF, 1'b0, error, data, known);
      regs.access(1'b0, REG_TABLE_SIZE, '0, '0, 1'b0, error, data, known);
      expect_equal("TABLE_SIZE limits", data, 32'h0044_00B1);
      regs.access(1'b0, REG_CNT_CLEAR, '0, '0, 1'b0, error, data, known);
      expect_equal("CNT_CLEAR reads 0", {error, known, data}, {2'b01, 32'h0});

      // tables
      regs.access(1'b1, TBL_CP_BASE, 32'd48, 4'hF, 1'b0, error, data, known);
      expect_equal("table write while running", error, 1);
      regs.access(1'b1, TBL_CP_BASE, 32'd49, 4'hF, 1'b1, error, data, known);
      expect_equal("continual pilot off the grid", error, 1);
      regs.access(1'b1, TBL_CP_BASE + 16'd4, 32'hFFFF_0030, 4'hF, 1'b1, error, data, known);
      expect_equal("continual pilot write", error, 0);
      regs.access(1'b1, TBL_CP_BASE, 32'd6819, 4'hF, 1'b1, error, data, known);
      expect_equal("continual pilot above 6,816", error, 1);
      regs.access(1'b1, TBL_TPS_BASE, 32'hFFFF_1AA1, 4'hF, 1'b1, error, data, known);
      expect_equal("TPS position above 6,816", error, 1);
      regs.access(1'b1, TBL_TPS_BASE, 32'hFFFF_1AA0, 4'hF, 1'b1, error, data, known);
      expect_equal("TPS position 6,816", error, 0);
      regs.access(1'b1, TBL_TPS_BASE, 32'd34, 4'h3, 1'b1, error, data, known);
      expect_equal("table write with partial strobes", error, 1);
      regs.access(1'b1, TBL_SIGN_BASE + 16'(4 * (TBL_SIGN_WORDS - 1)), 32'hDEAD_BEEF, 4'hF, 1'b1,
                  error, data, known);
      expect_equal("last sign word write", error, 0);
      regs.access(1'b1, TBL_SIGN_BASE + 16'(4 * TBL_SIGN_WORDS), 32'h1, 4'hF, 1'b1, error, data,
                  known);
      expect_equal("write past the sign table", error, 1);
      regs.reset();
      regs.access(1'b0, TBL_CP_BASE + 16'd4, '0, '0, 1'b1, error, data, known);
      expect_equal("table kept through reset", {error, known, data}, {2'b01, 32'h0000_0030});
      regs.access(1'b0, TBL_CP_BASE + 16'd4, '0, '0, 1'b0, error, data, known);
      expect_equal("table read while running", {error, data}, {1'b1, 32'h0});
      regs.access(1'b0, TBL_SNAP_BASE, '0, '0, 1'b0, error, data, known);
      expect_equal("snapshot read while running", error, 0);
      regs.access(1'b1, TBL_SNAP_BASE, '0, 4'hF, 1'b1, error, data, known);
      expect_equal("snapshot write", error, 1);
      regs.access(1'b0, TBL_SNAP_BASE + 16'(TBL_SNAP_STRIDE), '0, '0, 1'b1, error, data, known);
      expect_equal("second branch snapshot in a one-branch build", error, 1);
      regs.access(1'b0, REG_SNAP_INFO1, '0, '0, 1'b0, error, data, known);
      expect_equal("SNAP_INFO1 in a one-branch build", {error, known, data}, {2'b01, 32'h0});
      regs.access(1'b0, REG_EST_CTRL, '0, '0, 1'b0, error, data, known);
      expect_equal("EST_CTRL after reset", data, 32'h2000_3000);
    endfunction

    // Stream of symbols in 2K with consecutive tags, with one fault injected
    function int stream_errors(int fault);
      vb_stream_checker stream;
      logic [31:0] user;
      logic [31:0] data;
      bit last;
      stream = new();
      stream.set_mode(MODE_2K);
      for (int symbol = 0; symbol < 3; symbol++) begin
        user = {8'd5, 7'(symbol + 66), 1'b1, 16'(symbol + 100)};
        if (symbol + 66 >= SYMBOLS_PER_FRAME)
          user = {8'd6, 7'(symbol + 66 - SYMBOLS_PER_FRAME), 1'b1, 16'(symbol + 100)};
        if (fault == 4 && symbol == 2) user[15:0] = user[15:0] + 1'b1;
        if (fault == 5 && symbol == 1) user = {8'd0, 7'd3, 1'b0, 16'(symbol + 100)};
        if (fault == 6 && symbol == 2) user[23:17] = 7'd5;
        for (int n = 0; n < DATA_CARRIERS_2K; n++) begin
          if (fault == 1 && symbol == 1 && n == 700) continue;
          last = (n == DATA_CARRIERS_2K - 1);
          if (fault == 2 && symbol == 0 && n == 10) last = 1'b1;
          data = 32'(n * 7 + symbol);
          if (fault == 3 && symbol == 1 && n == 20) stream.beat(data, user ^ 32'h0100_0000, last);
          else stream.beat(data, user, last);
        end
      end
      stream.finish();
      return stream.errors;
    endfunction

    function void check_stream_checker();
      expect_equal("clean stream errors", stream_errors(0), 0);
      for (int fault = 1; fault <= 6; fault++) begin
        checks++;
        if (stream_errors(fault) == 0) begin
          errors++;
          $display("MISMATCH stream monitor missed fault %0d", fault);
        end
      end
    endfunction

  endclass

  initial begin
    refmodel_checks run;
    vb_tables tables;
    run = new();
    tables = new();
    tables.load_positions("dvbt_positions.txt");
    tables.build_reference();
    run.expect_equal("continual pilots", tables.continual.size(), CP_MAX);
    run.expect_equal("TPS carriers", tables.tps.size(), TPS_MAX);

    run.check_normalize();
    @(posedge clk);
    run.check_pilot_ls();
    @(posedge clk);
    run.check_carrier_maps(tables);
    @(posedge clk);
    run.check_sign_words(tables);
    @(posedge clk);
    run.check_packing();
    @(posedge clk);
    run.check_tps();
    @(posedge clk);
    run.check_stream_checker();
    @(posedge clk);
    run.check_registers();
    @(posedge clk);
    run.check_pilot_jobs(tables);
    @(posedge clk);
    run.check_phase_decisions();
    @(posedge clk);
    run.check_eq_jobs(tables);
    @(posedge clk);
    run.check_fft_jobs();
    @(posedge clk);
    run.check_tint_jobs(tables);
    @(posedge clk);
    run.check_fint_jobs();
    @(posedge clk);
    run.check_ingress_jobs();
    @(posedge clk);
    run.check_chain(tables);
    @(posedge clk);

    if (run.errors != 0) $fatal(1, "%0d of %0d checks failed", run.errors, run.checks);
    $display("TEST PASSED: %0d checks", run.checks);
    $finish;
  end

endmodule
