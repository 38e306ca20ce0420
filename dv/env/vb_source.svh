// Transmitter and channels together, giving ADC samples per branch and per-symbol truth
class vb_symbol_truth;
  int index;
  int symbol_in_frame;
  int frame;
  int start_sample;
  int copies;
  bit tps_bit;
  real carrier_re[];
  real carrier_im[];
  carrier_kind_e kind[];
  int level_i[];
  int level_q[];
endclass

class vb_source;

  vb_tx tx;
  vb_channel channels[$];
  vb_symbol_truth truth[$];
  real tx_re[$];
  real tx_im[$];

  // Branch 0 before and after the ADC, and the ADC samples of every branch
  real received_re[];
  real received_im[];
  cplx12_t samples[];
  cplx12_t branch_samples[$][];

  // Positions within the next run lost upstream or sent twice
  int dropped[$];
  int repeated[$];

  function new(vb_tx transmitter, vb_channel channel);
    tx = transmitter;
    channels.push_back(channel);
  endfunction

  // Branches share the tuner and ADC clock, so a new branch takes the offsets of branch 0
  function void add_branch(vb_channel channel);
    channel.cfo = channels[0].cfo;
    channel.cfo_phase = channels[0].cfo_phase;
    channel.ppm = channels[0].ppm;
    channel.start_time = channels[0].start_time;
    channels.push_back(channel);
  endfunction

  // Whole block: every symbol first, then each channel over all of them
  function void run(int symbols);
    vb_symbol_truth record;
    real symbol_re[$];
    real symbol_im[$];
    real branch_re[];
    real branch_im[];
    cplx12_t codes[];
    for (int s = 0; s < symbols; s++) begin
      record = new();
      record.start_sample = tx_re.size();
      record.copies = 1;
      if (s inside {dropped}) record.copies = 0;
      if (s inside {repeated}) record.copies = 2;
      symbol_re.delete();
      symbol_im.delete();
      tx.next(symbol_re, symbol_im);
      repeat (record.copies) begin
        foreach (symbol_re[n]) begin
          tx_re.push_back(symbol_re[n]);
          tx_im.push_back(symbol_im[n]);
        end
      end
      record.index = tx.symbol_index;
      record.symbol_in_frame = tx.symbol_in_frame;
      record.frame = tx.frame;
      record.tps_bit = tx.tps_bit;
      record.carrier_re = tx.carrier_re;
      record.carrier_im = tx.carrier_im;
      record.kind = tx.kind;
      record.level_i = tx.level_i;
      record.level_q = tx.level_q;
      truth.push_back(record);
    end

    branch_samples.delete();
    foreach (channels[b]) begin
      channels[b].fft_size = tx.fft_size;
      channels[b].propagate(tx_re, tx_im, branch_re, branch_im);
      channels[b].adc(branch_re, branch_im, codes);
      branch_samples.push_back(codes);
      if (b == 0) begin
        received_re = branch_re;
        received_im = branch_im;
      end
    end
    samples = branch_samples[0];
  endfunction

  // Append one branch's samples to a down-converter queue
  function void append_to(int branch, ref cplx12_t queue[$]);
    foreach (branch_samples[branch][n]) queue.push_back(branch_samples[branch][n]);
  endfunction

endclass
