// ============================================================================
// tb_model_cost_dpi.sv : model cost and rate entry points through DPI
// ============================================================================

module tb_model_cost_dpi;

  import "DPI-C" function int wv_model_cost_entry(input int address);
  import "DPI-C" function int wv_model_cost_coef(
    input int slice,
    input int band,
    input int ctx,
    input int component
  );
  import "DPI-C" function int wv_model_txb_rate(
    input int        tx_size,
    input int        tx_type,
    input int        plane,
    input int        nz_ctx,
    input int        is_inter,
    input shortint   levels[1024]
  );

  // ==========================================================================
  // Expected values from the bit-cost formula and the default probabilities
  // ==========================================================================
  localparam int YModeBase         = 18432;
  localparam int PartitionBase     = 20192;
  localparam int SkipBase          = 20256;
  localparam int PartitionEdgeBase = 20288;

  int errors = 0;

  function automatic int bit_cost(int probability, int bit_value);
    real p;
    p = bit_value ? 256 - probability : probability;
    return int'($floor(256.0 * (8.0 - $ln(p) / $ln(2.0)) + 0.5));
  endfunction

  task automatic expect_value(string what, int seen, int expected);
    if (seen != expected) begin
      $display("ERROR: %s is %0d, expected %0d", what, seen, expected);
      errors++;
    end
  endtask

  // Watchdog
  initial begin
    #1ms;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

  initial begin
    shortint levels[1024];
    int      rate;

    // Mode decision port: skip, partitions and the DC mode at context 0
    expect_value("skip 0 at ctx 0", wv_model_cost_entry(SkipBase + 0), bit_cost(192, 0));
    expect_value("skip 1 at ctx 2", wv_model_cost_entry(SkipBase + 5), bit_cost(64, 1));
    expect_value("NONE at ctx 0", wv_model_cost_entry(PartitionBase + 0), bit_cost(174, 0));
    expect_value("SPLIT at ctx 0", wv_model_cost_entry(PartitionBase + 3),
                 bit_cost(174, 1) + bit_cost(35, 1) + bit_cost(49, 1));
    expect_value("edge HORZ at ctx 0", wv_model_cost_entry(PartitionEdgeBase + 0),
                 bit_cost(35, 0));
    expect_value("edge SPLIT of VERT at ctx 0", wv_model_cost_entry(PartitionEdgeBase + 3),
                 bit_cost(49, 1));
    expect_value("DC_PRED at ctx 0", wv_model_cost_entry(YModeBase + 0), bit_cost(137, 0));
    expect_value("TM_PRED at ctx 0", wv_model_cost_entry(YModeBase + 9),
                 bit_cost(137, 1) + bit_cost(30, 0));
    expect_value("coefficient address on the md port", wv_model_cost_entry(100), 0);

    // Transform unit port: luma 4x4 intra, band 0, context 0 is {195, 29, 183}
    expect_value("eob component", wv_model_cost_coef(0, 0, 0, 0), bit_cost(195, 0));
    expect_value("more component", wv_model_cost_coef(0, 0, 0, 1), bit_cost(195, 1));
    expect_value("zero component", wv_model_cost_coef(0, 0, 0, 2), bit_cost(29, 0));
    expect_value("above_one component", wv_model_cost_coef(0, 0, 0, 5), bit_cost(183, 1));
    expect_value("invalid context", wv_model_cost_coef(0, 0, 3, 0), -1);

    // Coefficient rate: an empty block, then a single DC level of 1
    foreach (levels[i]) levels[i] = 0;
    expect_value("rate of an empty 4x4", wv_model_txb_rate(0, 0, 0, 0, 0, levels),
                 bit_cost(195, 0));
    levels[0] = 1;
    rate = wv_model_txb_rate(0, 0, 0, 0, 0, levels);
    expect_value("rate of a DC of 1", rate,
                 bit_cost(195, 1) + bit_cost(29, 1) + bit_cost(183, 0) + 256 +
                 wv_model_cost_coef(0, 1, 1, 0));
    expect_value("rate with a bad nz_ctx", wv_model_txb_rate(0, 0, 0, 3, 0, levels), -1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
