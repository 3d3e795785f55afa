// ============================================================================
// tb_csr.sv
// Configuration register testbench with register model
// ============================================================================

module tb_csr;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Cycles = 4000;
  localparam int Watchdog = 20000;
  localparam logic [31:0] IdValue = 32'h464C_5501;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  logic                    cfg_valid;
  logic                    cfg_ready;
  logic                    cfg_write;
  logic [CfgAddrWidth-1:0] cfg_addr;
  logic [CfgDataWidth-1:0] cfg_wdata;
  logic                    cfg_rvalid;
  logic [CfgDataWidth-1:0] cfg_rdata;
  cfg_t                    cfg;
  logic                    started;
  logic                    bp_ready;

  flu_csr u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_valid_i      (cfg_valid),
      .cfg_ready_o      (cfg_ready),
      .cfg_write_i      (cfg_write),
      .cfg_addr_i       (cfg_addr),
      .cfg_wdata_i      (cfg_wdata),
      .cfg_rvalid_o     (cfg_rvalid),
      .cfg_rdata_o      (cfg_rdata),
      .cfg_o            (cfg),
      .status_started_i (started),
      .status_bp_ready_i(bp_ready)
  );

  // --------------------------------------------------------------------------
  // Register model
  // --------------------------------------------------------------------------

  logic [8:0] model_disable;
  logic [6:0] model_fuse;
  int         errors;
  int         reads_checked;
  int         writes_done;
  int         cycle;

  function automatic logic [31:0] model_read(logic [11:0] addr);
    unique case (addr)
      12'h000: return {23'b0, model_disable};
      12'h004: return {25'b0, model_fuse};
      12'h008: return {30'b0, bp_ready, started};
      12'h00C: return IdValue;
      default: return 32'h0;
    endcase
  endfunction

  function automatic cfg_t model_cfg();
    cfg_t value;
    value.l0_btb_off      = model_disable[0];
    value.tage_off        = model_disable[1];
    value.ind_off         = model_disable[2];
    value.ras_off         = model_disable[3];
    value.uop_cache_off   = model_disable[4];
    value.loop_buffer_off = model_disable[5];
    value.fusion_off      = model_disable[6];
    value.sp_tracker_off  = model_disable[7];
    value.prefetch_off    = model_disable[8];
    value.fuse_pair_off   = model_fuse;
    return value;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  // A read accepted in one cycle returns its data in the next one
  logic        expect_read;
  logic [31:0] expect_data;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (cfg_ready !== 1'b0) begin
        fail("ready high in reset");
      end
      expect_read = 1'b0;
    end else begin
      if (cfg_rvalid !== expect_read) begin
        fail($sformatf("rvalid %b, expected %b", cfg_rvalid, expect_read));
      end else if (expect_read && (cfg_rdata !== expect_data)) begin
        fail($sformatf("read data %h, expected %h", cfg_rdata, expect_data));
      end else if (expect_read) begin
        reads_checked++;
      end
      if (cfg !== model_cfg()) begin
        fail($sformatf("cfg_o %h, expected %h", cfg, model_cfg()));
      end

      expect_read = 1'b0;
      if (cfg_valid && cfg_ready) begin
        if (cfg_write) begin
          writes_done++;
          if (cfg_addr == 12'h000) begin
            model_disable = cfg_wdata[8:0];
          end else if (cfg_addr == 12'h004) begin
            model_fuse = cfg_wdata[6:0];
          end
        end else begin
          expect_read = 1'b1;
          expect_data = model_read(cfg_addr);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 8) begin
      return 12'(pick % 4) << 2;
    end
    return 12'($urandom_range(0, 4095));
  endfunction

  task automatic drive_idle();
    cfg_valid = 1'b0;
    cfg_write = 1'b0;
    cfg_addr  = '0;
    cfg_wdata = '0;
  endtask

  task automatic reset_block(int hold);
    rst_n         = 1'b0;
    model_disable = '0;
    model_fuse    = '0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Issue one access and hold it until accepted
  task automatic access (logic write, logic [11:0] addr, logic [31:0] data);
    cfg_valid = 1'b1;
    cfg_write = write;
    cfg_addr  = addr;
    cfg_wdata = data;
    do begin
      @(posedge clk);
    end while (!cfg_ready);
    @(negedge clk);
    drive_idle();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors        = 0;
    reads_checked = 0;
    writes_done   = 0;
    cycle         = 0;
    started       = 1'b0;
    bp_ready      = 1'b0;
    expect_read   = 1'b0;
    drive_idle();

    // Access in the first cycle after reset
    #2;
    reset_block(4);
    access (1'b0, 12'h00C, '0);
    access (1'b0, 12'h000, '0);
    access (1'b0, 12'h004, '0);
    access (1'b0, 12'h008, '0);

    // Writes to read-only and unused addresses
    access (1'b1, 12'h00C, 32'hFFFF_FFFF);
    access (1'b1, 12'h008, 32'hFFFF_FFFF);
    access (1'b1, 12'h010, 32'hFFFF_FFFF);
    access (1'b0, 12'h00C, '0);
    access (1'b0, 12'h008, '0);
    access (1'b0, 12'h010, '0);

    // Every field on its own
    for (int bit_index = 0; bit_index < 9; bit_index++) begin
      access (1'b1, 12'h000, 32'h1 << bit_index);
      access (1'b0, 12'h000, '0);
    end
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      access (1'b1, 12'h004, 32'h1 << bit_index);
      access (1'b0, 12'h004, '0);
    end

    // Random back-to-back traffic with a reset in the middle
    for (int step = 0; step < Cycles; step++) begin
      @(negedge clk);
      started  = 1'($urandom_range(0, 1));
      bp_ready = 1'($urandom_range(0, 1));
      if (step == Cycles / 2) begin
        cfg_valid = 1'b1;
        cfg_write = 1'b1;
        cfg_addr  = 12'h000;
        cfg_wdata = 32'h1FF;
        reset_block(3);
        access (1'b0, 12'h000, '0);
      end
      if ($urandom_range(0, 3) != 0) begin
        cfg_valid = 1'b1;
        cfg_write = 1'($urandom_range(0, 1));
        cfg_addr  = random_addr();
        cfg_wdata = $urandom();
      end else begin
        drive_idle();
      end
    end
    @(negedge clk);
    drive_idle();
    repeat (4) @(negedge clk);

    if ((reads_checked < 100) || (writes_done < 100)) begin
      fail($sformatf("too little traffic: %0d reads, %0d writes", reads_checked, writes_done));
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d reads checked, %0d writes)", reads_checked, writes_done);
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
