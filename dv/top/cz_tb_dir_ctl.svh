// Directory rows and planted bit flips, shared by the tests and tb_top,
// which alone names the home slices' RAMs

// Sets per slice of the top, written by tb_top at time 0
int unsigned dir_sets = DIR_SETS;

// Rows written to the directory banks while dir_watch is set, by slice and
// set. A row is wider than any slice's at 4 sets or more.
localparam int unsigned DIR_ROW_MAX = 2048;
typedef logic [DIR_ROW_MAX-1:0] dir_row_t;

bit dir_watch = 1'b0;
dir_row_t dir_rows[longint unsigned];

// Bit flips not yet handed to the RAM backdoor. The bit counts from bit 0
// of way 0 of the row.
typedef struct {
  int unsigned tile;
  int unsigned set;
  int unsigned bit_pos;
} dir_flip_t;
dir_flip_t dir_flips[$];

function automatic longint unsigned dir_row_key(int unsigned tile, int unsigned set);
  return longint'(tile) * 65536 + longint'(set);
endfunction

// Entry layout from the bottom: sharers, state, tag, check bits. The set is
// the line's low bits.
function automatic int unsigned dir_set_bits();
  return $clog2(dir_sets);
endfunction

function automatic int unsigned dir_entry_bits();
  return SHARER_W + 3 + (LINE_W - dir_set_bits()) + ECC_W;
endfunction

function automatic int unsigned dir_set_of(cz_line_t line);
  return int'(line & cz_line_t'(dir_sets - 1));
endfunction

// Way of the slice's set whose entry is valid and holds the line, or -1
function automatic int dir_way_of(int unsigned tile, cz_line_t line);
  longint unsigned key;
  dir_row_t row;
  logic [127:0] entry;
  cz_dir_state_e state;
  cz_line_t tag;
  cz_line_t tag_mask;
  key = dir_row_key(tile, dir_set_of(line));
  if (!dir_rows.exists(key)) return -1;
  row = dir_rows[key];
  tag_mask = (cz_line_t'(1) << (LINE_W - dir_set_bits())) - 1;
  for (int w = 0; w < DIR_WAYS; w++) begin
    entry = 128'(row >> (w * dir_entry_bits()));
    state = cz_dir_state_e'(entry[SHARER_W+:3]);
    tag   = cz_line_t'(entry >> (SHARER_W + 3)) & tag_mask;
    if (state != DIR_I && state != DIR_X && tag == line >> dir_set_bits()) return w;
  end
  return -1;
endfunction

function automatic void dir_flip(int unsigned tile, cz_line_t line, int unsigned way,
                                 int unsigned bit_pos);
  dir_flip_t flip;
  flip.tile = tile;
  flip.set = dir_set_of(line);
  flip.bit_pos = way * dir_entry_bits() + bit_pos;
  dir_flips.push_back(flip);
endfunction
