// QEMU cross-check against the reference model
module abt_xcheck_tb;
  import abt_xcheck_pkg::*;

  string name;
  int errors;

  task automatic finish(string reason);
    if (reason == "") begin
      $display("TEST PASS qemu-%s", name);
      abt_xcheck_exit(0);
    end
    $display("TEST FAIL qemu-%s: %s", name, reason);
    abt_xcheck_exit(1);
  endtask

  function automatic string note_of(string line);
    for (int i = 0; i < line.len(); i++) if (line[i] == "#") return line.substr(i + 2, line.len() - 2);
    return "";
  endfunction

  initial begin
    string case_path;
    string qemu_path;
    string line;
    string key;
    string word;
    int fd;
    int index;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] fill_low;
    bit [63:0] fill_high;
    bit seen_end;
    bit seen_env;
    abt_ctx_t ctx;
    abt_access_t accesses[$];
    abt_load_t want[$];
    abt_mem_image mem;
    abt_xlate xlate;

    if (!$value$plusargs("NAME=%s", name)) name = "case";
    if (!$value$plusargs("CASE=%s", case_path) || !$value$plusargs("QEMU=%s", qemu_path))
      finish("needs +CASE= and +QEMU=");

    // Case file
    mem = new();
    xlate = new(mem, 1'b1);
    ctx = '{default: 0};
    fd = $fopen(case_path, "r");
    if (fd == 0) finish({"cannot open ", case_path});
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key == "access") begin
        abt_access_t access;
        void'($sscanf(line, "access %s %h", word, a));
        access.mode = mode_code(word);
        if (access.mode < 0) finish({"bad mode in ", line});
        access.va = a;
        access.ctx = ctx;
        access.ctx.virt = access.mode >= MODE_VS;
        access.note = note_of(line);
        accesses.push_back(access);
        continue;
      end
      void'($sscanf(line, "%s %h %h", key, a, b));
      case (key)
        "satp": ctx.satp = a;
        "vsatp": ctx.vsatp = a;
        "hgatp": ctx.hgatp = a;
        "mem": mem.poke(a[55:0], b);
        "error": for (int i = 0; i < 512; i++) mem.poke(a[55:0] + 56'(8 * i), 64'd0, 1'b1);
        "fill": begin
          fill_low = a;
          fill_high = b;
        end
        default: finish({"unknown line ", line});
      endcase
    end
    $fclose(fd);

    // Model outcomes and the L1 checks
    foreach (accesses[i]) begin
      abt_lookup lookup;
      abt_outcome_t outcome;
      abt_outcome_t outs[$];
      lookup = new();
      lookup.va = accesses[i].va;
      lookup.ctx = accesses[i].ctx;
      if (!xlate.local_answer(lookup, outcome)) begin
        xlate.outcomes(lookup, outs);
        if (outs.size() != 1) finish($sformatf("model gives %0d outcomes for access %0d", outs.size(), i));
        outcome = outs[0];
      end
      want.push_back(architectural(outcome, accesses[i]));
      if (!want[i].trap && (want[i].value < fill_low || want[i].value >= fill_high))
        finish($sformatf("access %0d reaches %h, outside the filled range", i, want[i].value));
    end

    // QEMU report
    fd = $fopen(qemu_path, "r");
    if (fd == 0) finish({"cannot open ", qemu_path});
    index = 0;
    seen_end = 0;
    seen_env = 0;
    while ($fgets(line, fd) > 0) begin
      abt_load_t seen;
      bit [63:0] number;
      bit [63:0] tinst;
      bit [63:0] fields[3];
      void'($sscanf(line, "%s", key));
      if (key == "END") seen_end = 1;
      if (key == "ENV") begin
        void'($sscanf(line, "ENV %h %h %h", fields[0], fields[1], fields[2]));
        if (!fields[0][MISA_H]) finish("QEMU has no hypervisor extension");
        if (fields[1][ENVCFG_ADUE] || fields[2][ENVCFG_ADUE]) finish("hardware A/D updating is on");
        seen_env = 1;
      end
      if (key != "R") continue;
      seen = '{default: 0};
      void'($sscanf(line, "R %h %s", number, word));
      if (number != 64'(index) || index >= accesses.size()) finish({"unexpected report ", line});
      if (word == "OK") begin
        void'($sscanf(line, "R %h OK %h %s", number, seen.value, seen.mode));
      end else begin
        seen.trap = 1;
        void'($sscanf(line, "R %h TRAP %h %h %h %h %s", number, seen.cause, seen.tval, seen.tval2, tinst, seen.mode));
        seen.implicit = tinst == TINST_PTE_READ_64 || tinst == TINST_PTE_READ_32;
      end
      if (!agrees(want[index], seen)) begin
        errors++;
        $display("access %0d, %s %h (%s)", index, mode_name(accesses[index].mode), accesses[index].va,
                 accesses[index].note);
        $display("  model: %s", load_str(want[index]));
        $display("  QEMU:  %s", load_str(seen));
      end
      index++;
    end
    $fclose(fd);

    if (!seen_env || !seen_end || index != accesses.size())
      finish($sformatf("QEMU reported %0d of %0d accesses and did not finish", index, accesses.size()));
    if (errors != 0) finish($sformatf("%0d of %0d accesses differ from the model", errors, accesses.size()));
    $display("%0d accesses agree", accesses.size());
    finish("");
  end
endmodule
