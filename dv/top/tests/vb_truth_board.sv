// Output symbols kept for comparison with the transmitted signal

class vb_truth_board extends vb_scoreboard;
  virtual vb_top_if vif;

  vb_sym_item items[$];
  int item_segment[$];
  longint item_cycle[$];

  // A new segment starts at every reset or restart, where the tag run may restart
  int segment = 0;

  function new(virtual vb_top_if vif);
    super.new();
    this.vif = vif;
  endfunction

  virtual function void observe(vb_sym_item item);
    observed++;
    items.push_back(item);
    item_segment.push_back(segment);
    item_cycle.push_back(longint'(vif.cycle));
  endfunction

  virtual function void restart();
    segment++;
  endfunction

  virtual function void final_check(bit leftover_allowed);
    $display("scoreboard: %0d symbols out, each compared with the transmitted data", observed);
  endfunction
endclass
