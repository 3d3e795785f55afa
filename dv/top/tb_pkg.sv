// ============================================================================
// tb_pkg.sv
// Shared memory, program trace and settings of the testbench
// ============================================================================

package tb_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // Random streams, one for each place that draws. A stream of its own
  // keeps each draw independent of the order in which the simulator runs
  // processes of one time step.
  typedef enum int unsigned {
    StreamResolve,
    StreamVtype,
    StreamRetire,
    StreamRename,
    StreamL2Latency,
    StreamL2Order,
    StreamL2Ready,
    StreamWalkLatency,
    StreamWalkReady,
    StreamTest,
    StreamFault,
    StreamFlush,
    StreamStep,
    StreamCount
  } tb_stream_e;

  class tb_config;
    string       test_name            = "";
    string       program_base         = "";
    int unsigned seed                 = 1;
    int unsigned watchdog_cycles      = 200000;

    // Rename and back end
    int unsigned rename_ready_percent = 100;
    int unsigned resolve_delay_min    = 0;
    int unsigned resolve_delay_max    = 0;
    int unsigned vtype_delay_min      = 4;
    int unsigned vtype_delay_max      = 12;
    int unsigned retire_delay_min     = 4;
    int unsigned retire_delay_max     = 16;
    // Cycles after an accepted redirect in which uops at rename still count
    // as the old path. Zero means the first uop transferred in the cycle
    // after the accepting edge must be on the new path.
    int unsigned flush_shadow_cycles  = 0;
    bit          check_uops           = 1;
    bit          fusion_on            = 0;
    bit          sp_tracker_on        = 0;

    // L2 and walker
    int unsigned l2_latency_min       = 8;
    int unsigned l2_latency_max       = 40;
    int unsigned l2_ar_ready_percent  = 80;
    bit          l2_interleave        = 1;
    // With l2_run_max set, ready bursts are held until l2_run_min to
    // l2_run_max of them are ready, or the oldest has waited l2_run_wait
    // cycles, and are then sent back to back
    int unsigned l2_run_min           = 0;
    int unsigned l2_run_max           = 0;
    int unsigned l2_run_wait          = 0;
    int unsigned walk_latency_min     = 4;
    int unsigned walk_latency_max     = 30;
    int unsigned walk_req_ready_percent = 100;

    // Xorshift64* state of each stream
    longint unsigned stream_state[StreamCount];

    function new();
      seed_streams();
    endfunction

    // Each stream starts from a splitmix64 step of the seed and its index,
    // which is never zero for the xorshift
    function void seed_streams();
      longint unsigned value;
      for (int unsigned stream = 0; stream < StreamCount; stream++) begin
        value = 64'(seed) + 64'h9E37_79B9_7F4A_7C15 * 64'(stream + 1);
        value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
        value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
        value = value ^ (value >> 31);
        stream_state[stream] = (value == 0) ? 64'h1 : value;
      end
    endfunction

    function int unsigned next(tb_stream_e stream);
      longint unsigned value;
      value = stream_state[stream];
      value = value ^ (value >> 12);
      value = value ^ (value << 25);
      value = value ^ (value >> 27);
      stream_state[stream] = value;
      value = value * 64'h2545_F491_4F6C_DD1D;
      return value[63:32];
    endfunction

    function int unsigned pick(tb_stream_e stream, int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (next(stream) % (high - low + 1));
    endfunction

    function bit chance(tb_stream_e stream, int unsigned percent);
      return (next(stream) % 100) < percent;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Sparse memory
  // --------------------------------------------------------------------------

  class tb_memory;
    logic [63:0]     words       [longint unsigned];
    bit              error_lines [longint unsigned];
    longint unsigned region_base [$];
    longint unsigned region_size [$];

    function new();
      add_region(64'h8000_0000, 64'h1000_0000);
    endfunction

    function void add_region(longint unsigned base, longint unsigned size);
      region_base.push_back(base);
      region_size.push_back(size);
    endfunction

    function bit backed(longint unsigned address);
      foreach (region_base[i]) begin
        if (address >= region_base[i] && address - region_base[i] < region_size[i]) return 1;
      end
      return 0;
    endfunction

    function logic [63:0] read64(longint unsigned address);
      if (words.exists(address >> 3)) return words[address >> 3];
      return 64'h0;
    endfunction

    function void write64(longint unsigned address, logic [63:0] data);
      words[address >> 3] = data;
    endfunction

    // Byte store of one to eight bytes within a doubleword
    function void write(longint unsigned address, logic [63:0] data, int unsigned size);
      logic [63:0] word;
      int unsigned shift;
      word  = read64(address);
      shift = 8 * (address & 7);
      for (int unsigned i = 0; i < size; i++) begin
        word[(shift+8*i)+:8] = data[(8*i)+:8];
      end
      write64(address, word);
    endfunction

    function logic [255:0] read_half_line(longint unsigned address);
      logic [255:0] data;
      longint unsigned base;
      base = address & ~64'h1F;
      for (int i = 0; i < 4; i++) data[(64*i)+:64] = read64(base + 8 * i);
      return data;
    endfunction

    function bit line_error(longint unsigned address);
      return error_lines.exists(address >> LineLsb);
    endfunction

    function void set_line_error(longint unsigned address);
      error_lines[address >> LineLsb] = 1;
    endfunction

    function void write_instruction(longint unsigned address, logic [31:0] encoding);
      write(address, {32'h0, encoding}, (encoding[1:0] == 2'b11) ? 4 : 2);
    endfunction

    // One address and one doubleword per line, both in hex
    function int load(string path);
      int              fd;
      int              count;
      longint unsigned address;
      logic [63:0]     data;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      count = 0;
      while ($fscanf(fd, "%h %h\n", address, data) == 2) begin
        write64(address, data);
        count++;
      end
      $fclose(fd);
      return count;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Program trace from the instruction-set simulator
  // --------------------------------------------------------------------------

  localparam int unsigned TraceSatp   = 1;
  localparam int unsigned TraceVtype  = 2;
  localparam int unsigned TraceStore  = 4;

  class tb_record;
    bit              trap;
    longint unsigned pc;
    logic [31:0]     encoding;
    int unsigned     priv;
    int unsigned     flags;
    logic [63:0]     satp;
    logic [63:0]     vtype;
    logic [63:0]     rs1_value;
    logic [63:0]     rs2_value;
    longint unsigned store_address;
    logic [63:0]     store_data;
    int unsigned     store_size;
    int unsigned     cause;
    logic [63:0]     tval;
    int unsigned     written_register;

    function int unsigned length();
      return (encoding[1:0] == 2'b11) ? 4 : 2;
    endfunction
  endclass

  class tb_trace;
    tb_record records[$];

    function int load(string path);
      int              fd;
      string           kind;
      tb_record        record;
      longint unsigned pc;
      longint unsigned encoding;
      longint unsigned priv;
      longint unsigned flags;
      longint unsigned satp;
      longint unsigned vtype;
      longint unsigned rs1;
      longint unsigned rs2;
      longint unsigned maddr;
      longint unsigned mdata;
      longint unsigned msize;
      longint unsigned cause;
      longint unsigned tval;
      longint unsigned wreg;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      while ($fscanf(fd, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", kind, pc, encoding, priv,
                     flags, satp, vtype, rs1, rs2, maddr, mdata, msize, cause, tval, wreg) == 15) begin
        record               = new();
        record.trap          = (kind == "T");
        record.pc            = pc;
        record.encoding      = encoding[31:0];
        record.priv          = int'(priv);
        record.flags         = int'(flags);
        record.satp          = satp;
        record.vtype         = vtype;
        record.rs1_value     = rs1;
        record.rs2_value     = rs2;
        record.store_address = maddr;
        record.store_data    = mdata;
        record.store_size    = int'(msize);
        record.cause         = int'(cause);
        record.tval          = tval;
        record.written_register = int'(wreg);
        records.push_back(record);
      end
      $fclose(fd);
      return records.size();
    endfunction
  endclass

  // Symbol table as printed by nm
  class tb_symbols;
    longint unsigned address[string];

    function int load(string path);
      int              fd;
      longint unsigned value;
      string           kind;
      string           name;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      while ($fscanf(fd, "%h %s %s\n", value, kind, name) == 3) address[name] = value;
      $fclose(fd);
      return address.num();
    endfunction

    function bit has(string name);
      return address.exists(name);
    endfunction

    function longint unsigned get(string name);
      if (!address.exists(name)) begin
        $error("symbol %s not found", name);
        return 0;
      end
      return address[name];
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Page tables
  // --------------------------------------------------------------------------

  localparam logic [7:0] PteV = 8'h01;
  localparam logic [7:0] PteR = 8'h02;
  localparam logic [7:0] PteW = 8'h04;
  localparam logic [7:0] PteX = 8'h08;
  localparam logic [7:0] PteU = 8'h10;
  localparam logic [7:0] PteG = 8'h20;
  localparam logic [7:0] PteA = 8'h40;
  localparam logic [7:0] PteD = 8'h80;

  // Builds Sv39 and Sv48 tables in the shared memory. Table pages come from
  // a pool that the test places away from program code.
  class tb_page_tables;
    tb_memory        memory;
    satp_mode_e      mode;
    longint unsigned root;
    longint unsigned next_free;

    function new(tb_memory memory, satp_mode_e mode, longint unsigned pool_base);
      this.memory    = memory;
      this.mode      = mode;
      this.root      = pool_base;
      this.next_free = pool_base + 4096;
      for (int i = 0; i < 512; i++) memory.write64(root + 8 * i, 64'h0);
    endfunction

    function int unsigned levels();
      return (mode == SATP_SV48) ? 4 : 3;
    endfunction

    function longint unsigned new_table();
      longint unsigned table_address;
      table_address = next_free;
      next_free += 4096;
      for (int i = 0; i < 512; i++) memory.write64(table_address + 8 * i, 64'h0);
      return table_address;
    endfunction

    // Leaf at level 0 (4 KiB), 1 (2 MiB), 2 (1 GiB) or 3 (512 GiB)
    function void map(longint unsigned va, longint unsigned pa, int unsigned level, logic [7:0] flags);
      longint unsigned table_address;
      longint unsigned pte_address;
      logic [63:0]     pte;
      table_address = root;
      for (int i = int'(levels()) - 1; i > int'(level); i--) begin
        pte_address = table_address + 8 * ((va >> (12 + 9 * i)) & 511);
        pte         = memory.read64(pte_address);
        if (pte[0] == 1'b0) begin
          longint unsigned next_table;
          next_table = new_table();
          pte        = {10'h0, next_table[55:12], 10'h001};
          memory.write64(pte_address, pte);
        end
        table_address = {pte[53:10], 12'h0};
      end
      pte_address = table_address + 8 * ((va >> (12 + 9 * level)) & 511);
      memory.write64(pte_address, {10'h0, pa[55:12], 2'b00, flags});
    endfunction

    function void unmap(longint unsigned va, int unsigned level);
      longint unsigned table_address;
      logic [63:0]     pte;
      table_address = root;
      for (int i = int'(levels()) - 1; i > int'(level); i--) begin
        pte = memory.read64(table_address + 8 * ((va >> (12 + 9 * i)) & 511));
        if (pte[0] == 1'b0) return;
        table_address = {pte[53:10], 12'h0};
      end
      memory.write64(table_address + 8 * ((va >> (12 + 9 * level)) & 511), 64'h0);
    endfunction

    function satp_t satp(asid_t asid);
      satp_t value;
      value.mode = mode;
      value.asid = asid;
      value.ppn  = PpnWidth'(root >> 12);
      return value;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Shared objects
  // --------------------------------------------------------------------------

  tb_config  config_h;
  tb_memory  memory_h;
  tb_trace   trace_h;
  tb_symbols symbols_h;

endpackage
