// Main memory behind the four bridges, filled with a pattern on first use
class cz_tb_memory;
  line_data_t      lines[cz_line_t];
  longint unsigned salt;

  function new(longint unsigned salt);
    this.salt = salt;
  endfunction

  function line_data_t pattern(cz_line_t line);
    line_data_t data;
    longint unsigned word;
    for (int w = 0; w < LINE_BITS / 64; w++) begin
      word = (longint'(line) * 64'h9e37_79b9_7f4a_7c15) ^ (longint'(w + 1) * 64'hc2b2_ae3d_27d4_eb4f)
          ^ salt;
      word ^= word >> 29;
      data[w*64+:64] = word;
    end
    return data;
  endfunction

  function line_data_t read(cz_line_t line);
    if (!lines.exists(line)) lines[line] = pattern(line);
    return lines[line];
  endfunction

  function void write(cz_line_t line, line_data_t data, line_strb_t strb);
    line_data_t merged;
    merged = read(line);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) merged[b*8+:8] = data[b*8+:8];
    end
    lines[line] = merged;
  endfunction
endclass
