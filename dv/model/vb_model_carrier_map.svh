// Carrier kinds, FFT bins and data-carrier order of one mode
class vb_carrier_map;

  fft_mode_e mode;
  int fft_size;
  int carrier_count;
  int continual[$];
  int tps[$];
  bit is_continual[];
  bit is_tps[];

  // Tables hold the 8K lists; a mode uses the entries below its carrier count
  function new(fft_mode_e mode, int continual_table[$], int tps_table[$]);
    this.mode = mode;
    fft_size = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    carrier_count = (mode == MODE_8K) ? CARRIERS_8K : CARRIERS_2K;
    is_continual = new[carrier_count];
    is_tps = new[carrier_count];
    foreach (continual_table[n]) begin
      if (continual_table[n] < carrier_count) begin
        continual.push_back(continual_table[n]);
        is_continual[continual_table[n]] = 1'b1;
      end
    end
    foreach (tps_table[n]) begin
      if (tps_table[n] < carrier_count) begin
        tps.push_back(tps_table[n]);
        is_tps[tps_table[n]] = 1'b1;
      end
    end
  endfunction

  function int bin_of(int carrier);
    return (carrier - (carrier_count - 1) / 2 + fft_size) % fft_size;
  endfunction

  function int carrier_of_bin(int bin);
    int carrier;
    carrier = (bin + (carrier_count - 1) / 2) % fft_size;
    return (carrier < carrier_count) ? carrier : -1;
  endfunction

  function bit is_scattered(int carrier, int pilot_phase);
    return (carrier % SP_SPACING) == SP_STEP * pilot_phase;
  endfunction

  // Continual pilots first, so one on a scattered position is CARRIER_CP
  function carrier_kind_e kind(int carrier, int pilot_phase);
    if (is_continual[carrier]) return CARRIER_CP;
    if (is_tps[carrier]) return CARRIER_TPS;
    if (is_scattered(carrier, pilot_phase)) return CARRIER_SP;
    return CARRIER_DATA;
  endfunction

  function void data_carriers(int pilot_phase, ref int carriers[$]);
    carriers.delete();
    for (int k = 0; k < carrier_count; k++) begin
      if (kind(k, pilot_phase) == CARRIER_DATA) carriers.push_back(k);
    end
  endfunction

  function int data_count();
    return (mode == MODE_8K) ? DATA_CARRIERS_8K : DATA_CARRIERS_2K;
  endfunction

  // Pilots of a symbol in carrier order, each with its grid position k / 3
  function void pilot_carriers(int pilot_phase, ref int carriers[$]);
    carriers.delete();
    for (int k = 0; k < carrier_count; k++) begin
      if (kind(k, pilot_phase) inside {CARRIER_SP, CARRIER_CP}) carriers.push_back(k);
    end
  endfunction

  function int grid_of(int carrier);
    return carrier / GRID_STEP;
  endfunction

endclass
