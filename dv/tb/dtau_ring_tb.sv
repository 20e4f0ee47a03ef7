module dtau_ring_tb;
  import dtau_pkg::*;

  localparam int NumRegions = 3;
  localparam int MaxFlight = 2;
  localparam int TimeoutCycles = 200_000;

  // ---------------------------------------------------------------------------
  // REGIONS
  // ---------------------------------------------------------------------------

  dtau_tb #(.Region(0)) region0 ();
  dtau_tb #(.Region(1)) region1 ();
  dtau_tb #(.Region(2)) region2 ();

  dtau_link_t tau_tx[NumRegions] [2];
  logic       done  [NumRegions];
  logic       failed[NumRegions];

  assign tau_tx[0] = '{region0.link_tx[0], region0.link_tx[1]};
  assign tau_tx[1] = '{region1.link_tx[0], region1.link_tx[1]};
  assign tau_tx[2] = '{region2.link_tx[0], region2.link_tx[1]};
  assign done      = '{region0.region_done, region1.region_done, region2.region_done};
  assign failed    = '{region0.region_failed, region1.region_failed, region2.region_failed};

  // ---------------------------------------------------------------------------
  // EXCHANGE LINKS
  // ---------------------------------------------------------------------------

  // Lane l of region r takes link l % 2 of region r - 1 (l < 2) or r + 1, after
  // flight[r][l] cycles. The region benches run in step on clocks of one phase,
  // so the delay line follows the clock of region 0.
  int         flight [NumRegions][NumExchLanes];
  dtau_link_t delayed[NumRegions][NumExchLanes] [MaxFlight + 1];
  dtau_link_t exch   [NumRegions][NumExchLanes];

  function automatic int source_region(int region, int lane);
    return (lane < 2) ? (region + NumRegions - 1) % NumRegions : (region + 1) % NumRegions;
  endfunction

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    for (genvar l = 0; l < NumExchLanes; l++) begin : g_lane
      assign delayed[r][l][0] = tau_tx[source_region(r, l)][l%2];

      for (genvar d = 1; d <= MaxFlight; d++) begin : g_stage
        always_ff @(posedge region0.clk) delayed[r][l][d] <= delayed[r][l][d-1];
      end

      assign exch[r][l] = delayed[r][l][flight[r][l]];
    end
  end

  assign region0.ring_rx = exch[0];
  assign region1.ring_rx = exch[1];
  assign region2.ring_rx = exch[2];

  // ---------------------------------------------------------------------------
  // FLIGHTS
  // ---------------------------------------------------------------------------

  // flight.txt holds one line per region with the flights of its four lanes
  task automatic load_flights(output bit ok);
    string ring_dir;
    int    fd;
    ok = 0;
    flight = '{default: 0};
    if (!$value$plusargs("ring=%s", ring_dir)) return;
    fd = $fopen({ring_dir, "/flight.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s/flight.txt", ring_dir);
      return;
    end
    for (int r = 0; r < NumRegions; r++) begin
      int count;
      count = $fscanf(fd, "%d %d %d %d", flight[r][0], flight[r][1], flight[r][2], flight[r][3]);
      if (count != 4) begin
        $display("ERROR flight.txt: line %0d is not four flights", r + 1);
        $fclose(fd);
        return;
      end
      for (int l = 0; l < NumExchLanes; l++) begin
        if (flight[r][l] < 0 || flight[r][l] > MaxFlight) begin
          $display("ERROR flight.txt: region %0d lane %0d flight %0d", r, l, flight[r][l]);
          $fclose(fd);
          return;
        end
      end
    end
    $fclose(fd);
    ok = 1;
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------

  initial begin : main
    bit ok;
    bit any_failed;
    load_flights(ok);
    fork
      wait (done[0] && done[1] && done[2]);
      repeat (TimeoutCycles) @(posedge region0.clk);
    join_any
    any_failed = !ok;
    for (int r = 0; r < NumRegions; r++) begin
      if (!done[r]) $display("ERROR region %0d did not finish", r);
      any_failed |= !done[r] || failed[r];
    end
    if (any_failed) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
