// Cold candidate list model

package tb_scanner_model_pkg;

  localparam int MAX_HOSTS = 8;
  localparam int MAX_ENTRIES = 16;
  localparam int SLOTS = 16;
  localparam int SWEEPS_MAX = 15;

  class cold_list_model;
    int hosts;
    int entries;
    bit used[MAX_HOSTS][MAX_ENTRIES];
    int page[MAX_HOSTS][MAX_ENTRIES];
    int sweeps[MAX_HOSTS][MAX_ENTRIES];

    // Events seen, for the coverage summary
    int entered;
    int passed_over;
    int raised;
    int saturated;
    int dropped;
    int taken;

    function new(int host_count, int entry_count);
      hosts   = host_count;
      entries = entry_count;
      clear();
    endfunction

    function void clear();
      for (int h = 0; h < MAX_HOSTS; h++) begin
        for (int e = 0; e < MAX_ENTRIES; e++) begin
          used[h][e]   = 1'b0;
          page[h][e]   = 0;
          sweeps[h][e] = 0;
        end
      end
    endfunction

    function int size(int host);
      int count = 0;
      for (int e = 0; e < entries; e++) begin
        if (used[host][e]) count++;
      end
      return count;
    endfunction

    function bit listed(int host, int pool_page);
      for (int e = 0; e < entries; e++) begin
        if (used[host][e] && page[host][e] == pool_page) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int first_free(int host);
      for (int e = 0; e < entries; e++) begin
        if (!used[host][e]) return e;
      end
      return -1;
    endfunction

    // Apply the visit of one table line to its owner's list
    function void visit(int host, int tline, bit error, bit [SLOTS-1:0] cold);
      bit [SLOTS-1:0] found_cold;
      int free_entry;
      found_cold = error ? '0 : cold;

      // Listed pages of the line leave, or count another sweep
      for (int e = 0; e < entries; e++) begin
        if (used[host][e] && page[host][e] / SLOTS == tline) begin
          if (!found_cold[page[host][e]%SLOTS]) begin
            used[host][e] = 1'b0;
            dropped++;
          end else if (sweeps[host][e] < SWEEPS_MAX) begin
            sweeps[host][e]++;
            raised++;
          end else begin
            saturated++;
          end
        end
      end

      // Enter new cold pages in page order, each into the lowest free entry
      for (int s = 0; s < SLOTS; s++) begin
        if (found_cold[s] && !listed(host, tline * SLOTS + s)) begin
          free_entry = first_free(host);
          if (free_entry < 0) begin
            passed_over++;
          end else begin
            used[host][free_entry]   = 1'b1;
            page[host][free_entry]   = tline * SLOTS + s;
            sweeps[host][free_entry] = 1;
            entered++;
          end
        end
      end
    endfunction

    // Highest count, lowest entry of equal counts; -1 when empty
    function int head(int host);
      int best = -1;
      for (int e = 0; e < entries; e++) begin
        if (used[host][e] && (best < 0 || sweeps[host][e] > sweeps[host][best])) best = e;
      end
      return best;
    endfunction

    function void take(int host);
      int best = head(host);
      if (best >= 0) begin
        used[host][best] = 1'b0;
        taken++;
      end
    endfunction
  endclass

endpackage
