// Table images that firmware loads over APB
class vb_tables;

  int continual[$];
  int tps[$];
  bit reference[CARRIERS_8K];

  function void load_positions(string path);
    int fd;
    string line;
    string key;
    int value;
    continual.delete();
    tps.delete();
    void'($value$plusargs("positions=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "vb_tables: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d", key, value) != 2) $fatal(1, "vb_tables: bad line '%s'", line);
      if (key == "cp") continual.push_back(value);
      else if (key == "tps") tps.push_back(value);
      else $fatal(1, "vb_tables: bad line '%s'", line);
    end
    $fclose(fd);
  endfunction

  // w_k from X^11 + X^2 + 1, all ones at carrier 0
  function void build_reference();
    bit [10:0] state;
    state = '1;
    foreach (reference[k]) begin
      reference[k] = state[0];
      state = {state[0] ^ state[2], state[10:1]};
    end
  endfunction

  // Bit j of word i is w_k of carrier 32 i + j
  function logic [APB_DATA_W-1:0] sign_word(int index);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    for (int j = 0; j < APB_DATA_W; j++) begin
      if (APB_DATA_W * index + j < CARRIERS_8K) word[j] = reference[APB_DATA_W*index+j];
    end
    return word;
  endfunction

  function logic [APB_DATA_W-1:0] continual_word(int index);
    return APB_DATA_W'(continual[index]);
  endfunction

  function logic [APB_DATA_W-1:0] tps_word(int index);
    return APB_DATA_W'(tps[index]);
  endfunction

  function logic [APB_DATA_W-1:0] table_size_word();
    return APB_DATA_W'((tps.size() << 16) | continual.size());
  endfunction

endclass
