package tb_inject_pkg;
  localparam int unsigned MAX_WIDTH = 576;

  typedef logic [MAX_WIDTH-1:0] word_t;

  // instances of the RAM hooks, by hierarchical path
  string paths[$];

  // one armed fault at a time
  bit armed;
  bit target[int];
  word_t match_mask;
  word_t match_value;
  word_t flip_mask;

  // where and on what the last fault landed
  int fired_id = -1;
  int fired_count;
  word_t fired_data;

  function automatic int register(string path);
    paths.push_back(path);
    return paths.size() - 1;
  endfunction

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Arms every hook whose path holds all the parts. The next read through one
  // of them whose data matches value under mask returns that data with the
  // flip bits inverted, and the fault is then disarmed. Returns the number of
  // hooks armed.
  function automatic int arm(string parts[$], word_t mask, word_t value, word_t flip);
    bit take;
    target.delete();
    foreach (paths[id]) begin
      take = 1;
      foreach (parts[k]) begin
        take &= contains(paths[id], parts[k]);
      end
      if (take) begin
        target[id] = 1;
      end
    end
    match_mask = mask;
    match_value = value & mask;
    flip_mask = flip;
    fired_id = -1;
    armed = target.size() > 0;
    return target.size();
  endfunction

  function automatic void disarm();
    armed = 0;
    target.delete();
  endfunction

  function automatic bit fired();
    return fired_id >= 0;
  endfunction

  function automatic string fired_path();
    return fired_id >= 0 ? paths[fired_id] : "";
  endfunction

  // index in brackets after name in the fired path, -1 if absent
  function automatic int fired_index(string name);
    string path;
    int value;
    path = fired_path();
    for (int i = 0; i + name.len() < path.len(); i++) begin
      if (path.substr(i, i + name.len()) == {name, "["}) begin
        value = 0;
        for (int k = i + name.len() + 1; k < path.len() && path[k] != "]"; k++) begin
          value = value * 10 + int'(path[k]) - int'("0");
        end
        return value;
      end
    end
    return -1;
  endfunction

  // called by a hook for each read while armed; true when it must corrupt
  function automatic bit take_read(int id, word_t data);
    if (!armed || !target.exists(id) || (data & match_mask) !== match_value) begin
      return 0;
    end
    armed = 0;
    fired_id = id;
    fired_count++;
    fired_data = data;
    return 1;
  endfunction
endpackage
