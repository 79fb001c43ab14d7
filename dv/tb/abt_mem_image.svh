// Page-table memory contents with the history of every edited word

typedef struct {
  bit [64:0] value;
  longint ts;
  longint te;
} abt_word_hist_t;

typedef struct {
  longint t_ar;
  longint t_r;
} abt_err_event_t;

class abt_mem_image;
  // bit 64 of a word marks an address that answers with an AXI error
  bit [64:0] words[bit [52:0]];
  longint since[bit [52:0]];
  abt_word_hist_t hist[bit [52:0]][$];
  abt_err_event_t errs[bit [52:0]][$];
  int edits;

  function bit [64:0] peek(bit [55:0] pa);
    if (words.exists(pa[55:3])) return words[pa[55:3]];
    return '0;
  endfunction

  // Initial image, written before any lookup can see it
  function void poke(bit [55:0] pa, bit [63:0] value, bit error = 1'b0);
    words[pa[55:3]] = {error, value};
  endfunction

  // Runtime edit by the OS agent
  function void edit(bit [55:0] pa, bit [63:0] value, longint now, bit error = 1'b0);
    abt_word_hist_t h;
    bit [52:0] index = pa[55:3];
    h.value = peek(pa);
    h.ts = since.exists(index) ? since[index] : 0;
    h.te = now;
    hist[index].push_back(h);
    words[index] = {error, value};
    since[index] = now;
    edits++;
  endfunction

  function void note_error(bit [55:0] pa, longint t_ar, longint t_r);
    abt_err_event_t e;
    e.t_ar = t_ar;
    e.t_r = t_r;
    errs[pa[55:3]].push_back(e);
  endfunction
endclass
