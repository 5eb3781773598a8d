// Stream half of the first-path engine, placed as a unit of its own.
module eu_fp_stream (
    input logic              clk,
    input logic              rst_n,
          eu_fp_scan_if.scan scan
);

  eu_fp_scan u_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (scan.clear),
      .size            (scan.size),
      .cyclic          (scan.cyclic),
      .tail_start      (scan.tail_start),
      .tail_log2       (scan.tail_log2),
      .lag_log2        (scan.lag_log2),
      .copy_cancel     (scan.copy_cancel),
      .window_start    (scan.window_start),
      .thresh_mult     (scan.thresh_mult),
      .side_on         (scan.side_on),
      .pulses_level    (scan.pulses_level),
      .sidelobe_shift  (scan.sidelobe_shift),
      .in_valid        (scan.in_valid),
      .in_idx          (scan.in_idx),
      .in_tap          (scan.in_tap),
      .in_last         (scan.in_last),
      .read_valid      (scan.read_valid),
      .read_tap        (scan.read_tap),
      .read_slot       (scan.read_slot),
      .read_idx        (scan.read_idx),
      .read_power_valid(scan.read_power_valid),
      .read_power      (scan.read_power),
      .read_power_slot (scan.read_power_slot),
      .done            (scan.done),
      .noise           (scan.noise),
      .peak_valid      (scan.peak_valid),
      .peak_power      (scan.peak_power),
      .peak_idx        (scan.peak_idx),
      .crossings       (scan.crossings),
      .level_valid     (scan.level_valid),
      .level_slot      (scan.level_slot),
      .level           (scan.level),
      .thresh_level    (scan.thresh_level)
  );

endmodule
