// =============================================================================
// jm_model_program.svh : one program bank and program files
// =============================================================================

// Everything one bank holds: entries, class table and the PROGRAM and
// SEARCH_BUDGET registers
class jm_program;
  tcam_entry_t  entry  [512];
  action_t      action [512];
  bit           valid  [512];
  class_start_t classes[16];
  program_t     number;
  bit           default_keep;
  logic [15:0]  budget;
  string        name;

  // Entries and class frames in file order, for loading through registers
  int           loaded_entries[$];
  int           loaded_classes[$];

  function new(string name = "");
    this.name = name;
    clear();
  endfunction

  function void clear();
    foreach (valid[i]) begin
      valid[i] = 1'b0;
      entry[i] = '0;
      action[i] = '0;
    end
    foreach (classes[c]) classes[c] = '0;
    number = '0;
    default_keep = 0;
    budget = '0;
    loaded_entries.delete();
    loaded_classes.delete();
  endfunction

  function jm_program copy();
    jm_program other = new(name);
    other.entry = entry;
    other.action = action;
    other.valid = valid;
    other.classes = classes;
    other.number = number;
    other.default_keep = default_keep;
    other.budget = budget;
    other.loaded_entries = loaded_entries;
    other.loaded_classes = loaded_classes;
    return other;
  endfunction

  function void set_entry(int index, tcam_entry_t value, action_t result);
    entry[index] = value;
    action[index] = result;
    valid[index] = 1'b1;
  endfunction

  // Lowest valid matching index, or -1
  function int lookup(search_key_t key);
    for (int i = 0; i < 512; i++) begin
      if (valid[i] && (((key ^ entry[i].value) & entry[i].mask) == '0)) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Program file: lines "class C EC ES NC NS" and "entry I VALUE MASK ACTION",
  // all fields hexadecimal, '#' starts a comment line
  // ---------------------------------------------------------------------------

  function bit load(string path, output string error);
    int          fd;
    string       line;
    string       word;
    int          count;
    int          index;
    logic [111:0] value;
    logic [111:0] mask;
    logic [95:0] result;
    int          number = 0;
    logic [11:0] fields[4];

    error = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = $sformatf("cannot open program file %s", path);
      return 0;
    end
    name = path;
    while ($fgets(line, fd) > 0) begin
      number++;
      if (line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n") continue;
      count = $sscanf(line, "%s", word);
      if (count != 1) continue;
      if (word == "entry") begin
        count = $sscanf(line, "entry %h %h %h %h", index, value, mask, result);
        if (count != 4 || index < 0 || index > 511) begin
          error = $sformatf("%s:%0d: bad entry line", path, number);
          break;
        end
        set_entry(index, '{value: value, mask: mask}, action_t'(result));
        loaded_entries.push_back(index);
      end else if (word == "class") begin
        count = $sscanf(line, "class %h %h %h %h %h", index, fields[0], fields[1], fields[2], fields[3]);
        if (count != 5 || index < 0 || index > 15) begin
          error = $sformatf("%s:%0d: bad class line", path, number);
          break;
        end
        classes[index].entry.channel = fields[0];
        classes[index].entry.state = fields[1];
        classes[index].new_flow.channel = fields[2];
        classes[index].new_flow.state = fields[3];
        loaded_classes.push_back(index);
      end else begin
        error = $sformatf("%s:%0d: unknown line '%s'", path, number, word);
        break;
      end
    end
    $fclose(fd);
    return error == "";
  endfunction
endclass
