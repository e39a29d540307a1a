// Unit bench of the shared cells.
module ram_tb;

  localparam int unsigned NumChecks = 15;
  localparam int unsigned WatchdogCycles = 100000;
  localparam real HalfPeriod = 1.0;

  // SEEDS
  localparam int unsigned SeedSquareArray = 32'h5eed_0101;
  localparam int unsigned SeedPartialRow = 32'h5eed_0102;
  localparam int unsigned SeedWideRegistered = 32'h5eed_0103;
  localparam int unsigned SeedDeepRegistered = 32'h5eed_0104;
  localparam int unsigned SeedSmallFlops = 32'h5eed_0105;
  localparam int unsigned SeedMaskedTiles = 32'h5eed_0201;
  localparam int unsigned SeedMaskedRegistered = 32'h5eed_0202;
  localparam int unsigned SeedMaskedNarrow = 32'h5eed_0203;
  localparam int unsigned SeedMaskedDeep = 32'h5eed_0204;
  localparam int unsigned SeedMaskedFlops = 32'h5eed_0205;
  localparam int unsigned SeedMaskedLanes = 32'h5eed_0206;
  localparam int unsigned SeedFifoFour = 32'h5eed_0301;
  localparam int unsigned SeedFifoFive = 32'h5eed_0302;
  localparam int unsigned SeedFifoOne = 32'h5eed_0303;
  localparam int unsigned SeedResetSync = 32'h5eed_0401;

  logic clk;
  logic [NumChecks-1:0] done;
  logic [NumChecks-1:0] passed;
  logic [NumChecks-1:0] chosen;  // every check, or the one named by +CASE
  string names[NumChecks];

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ONE-PORT RAMS
  ram_1rw_check #(
      .Name ("ram_1rw_300x300"),
      .Depth(300),
      .Width(300),
      .Seed (SeedSquareArray)
  ) u_1rw_square (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0])
  );

  ram_1rw_check #(
      .Name ("ram_1rw_700x45"),
      .Depth(700),
      .Width(45),
      .Seed (SeedPartialRow)
  ) u_1rw_partial_row (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1])
  );

  ram_1rw_check #(
      .Name("ram_1rw_140x140_registered"),
      .Depth(140),
      .Width(140),
      .RegisterMux(1'b1),
      .Seed(SeedWideRegistered)
  ) u_1rw_wide_registered (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2])
  );

  ram_1rw_check #(
      .Name("ram_1rw_4100x30_registered"),
      .Depth(4100),
      .Width(30),
      .RegisterMux(1'b1),
      .Seed(SeedDeepRegistered)
  ) u_1rw_deep_registered (
      .clk_i   (clk),
      .done_o  (done[3]),
      .passed_o(passed[3])
  );

  ram_1rw_check #(
      .Name ("ram_1rw_64x32"),
      .Depth(64),
      .Width(32),
      .Seed (SeedSmallFlops)
  ) u_1rw_small (
      .clk_i   (clk),
      .done_o  (done[4]),
      .passed_o(passed[4])
  );

  // ONE-READ ONE-WRITE RAMS
  ram_1r1w_check #(
      .Name ("ram_1r1w_300x100"),
      .Depth(300),
      .Width(100),
      .Seed (SeedMaskedTiles)
  ) u_1r1w_tiles (
      .clk_i   (clk),
      .done_o  (done[5]),
      .passed_o(passed[5])
  );

  ram_1r1w_check #(
      .Name("ram_1r1w_200x70_registered"),
      .Depth(200),
      .Width(70),
      .RegisterMux(1'b1),
      .Seed(SeedMaskedRegistered)
  ) u_1r1w_registered (
      .clk_i   (clk),
      .done_o  (done[6]),
      .passed_o(passed[6])
  );

  ram_1r1w_check #(
      .Name ("ram_1r1w_40x120"),
      .Depth(40),
      .Width(120),
      .Seed (SeedMaskedNarrow)
  ) u_1r1w_narrow (
      .clk_i   (clk),
      .done_o  (done[7]),
      .passed_o(passed[7])
  );

  ram_1r1w_check #(
      .Name ("ram_1r1w_1000x24"),
      .Depth(1000),
      .Width(24),
      .Seed (SeedMaskedDeep)
  ) u_1r1w_deep (
      .clk_i   (clk),
      .done_o  (done[8]),
      .passed_o(passed[8])
  );

  ram_1r1w_check #(
      .Name ("ram_1r1w_64x64"),
      .Depth(64),
      .Width(64),
      .Seed (SeedMaskedFlops)
  ) u_1r1w_small (
      .clk_i   (clk),
      .done_o  (done[9]),
      .passed_o(passed[9])
  );

  ram_1r1w_check #(
      .Name("ram_1r1w_600x12_registered"),
      .Depth(600),
      .Width(12),
      .RegisterMux(1'b1),
      .Seed(SeedMaskedLanes)
  ) u_1r1w_lanes (
      .clk_i   (clk),
      .done_o  (done[14]),
      .passed_o(passed[14])
  );

  // FIFOS AND RESET
  fifo_check #(
      .Name ("fifo_depth4"),
      .Depth(4),
      .Seed (SeedFifoFour)
  ) u_fifo_four (
      .clk_i   (clk),
      .done_o  (done[10]),
      .passed_o(passed[10])
  );

  fifo_check #(
      .Name ("fifo_depth5"),
      .Depth(5),
      .Seed (SeedFifoFive)
  ) u_fifo_five (
      .clk_i   (clk),
      .done_o  (done[11]),
      .passed_o(passed[11])
  );

  fifo_check #(
      .Name ("fifo_depth1"),
      .Depth(1),
      .Seed (SeedFifoOne)
  ) u_fifo_one (
      .clk_i   (clk),
      .done_o  (done[12]),
      .passed_o(passed[12])
  );

  rst_sync_check #(
      .Name("rst_sync"),
      .Seed(SeedResetSync)
  ) u_rst_sync (
      .clk_i   (clk),
      .done_o  (done[13]),
      .passed_o(passed[13])
  );

  // RESULTS
  initial begin
    string chosen_case;
    int unsigned passed_checks;
    int unsigned failed_checks;

    names = '{
        "ram_1rw_300x300",
        "ram_1rw_700x45",
        "ram_1rw_140x140_registered",
        "ram_1rw_4100x30_registered",
        "ram_1rw_64x32",
        "ram_1r1w_300x100",
        "ram_1r1w_200x70_registered",
        "ram_1r1w_40x120",
        "ram_1r1w_1000x24",
        "ram_1r1w_64x64",
        "fifo_depth4",
        "fifo_depth5",
        "fifo_depth1",
        "rst_sync",
        "ram_1r1w_600x12_registered"
    };

    chosen = '1;
    if ($value$plusargs("CASE=%s", chosen_case)) begin
      for (int check = 0; check < NumChecks; check++) chosen[check] = names[check] == chosen_case;
    end

    fork
      wait (&(done | ~chosen));
      repeat (WatchdogCycles) @(posedge clk);
    join_any

    passed_checks = 0;
    failed_checks = 0;
    for (int check = 0; check < NumChecks; check++) begin
      if (!chosen[check]) continue;
      if (!done[check]) begin
        $display("FAIL %s (watchdog after %0d cycles)", names[check], WatchdogCycles);
      end else if (passed[check]) begin
        $display("PASS %s", names[check]);
      end else begin
        $display("FAIL %s", names[check]);
      end
      if (done[check] && passed[check]) passed_checks++;
      else failed_checks++;
    end
    if (chosen == '0) begin
      $display("FAIL no case named %s", chosen_case);
      failed_checks++;
    end
    $display("ram: %0d passed, %0d failed", passed_checks, failed_checks);
    $finish;
  end

endmodule
