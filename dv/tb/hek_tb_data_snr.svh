// Slicer SNR from DATA entry and the gate status bit, for the link checks

// The SNR is taken from the slicer probe point over the symbols of DATA pairs
// (the slicer's data flag). With err[m] = q[m] - 8192*d[m] and equally likely
// PAM3 symbols at +-8192, it is 10*log10((2/3) * 8192^2 / mean(err^2)), the same
// figure that link and link2 have always printed. Two figures are kept: the
// first 2,000 DATA symbols after every DATA entry, and every DATA symbol of the
// run. A DATA stretch begins with the first DATA symbol after a CONVERGE symbol,
// so a retrain starts a new entry figure.
localparam longint EntrySnrSymbols = 2_000;
localparam real SnrTargetDb = 22.0;
localparam int StatusGateExpired = 17;

real entry_error_sum;
longint entry_count;
real entry_snr[$];
longint data_entries;
real whole_error_sum;
longint whole_count;
bit last_slicer_data;

function automatic real data_snr_db(real error_sum, longint count);
  if (count == 0) return -999.0;
  if (error_sum <= 0.0) return 999.0;
  return 10.0 * $log10((2.0 / 3.0) * 8192.0 * 8192.0 * real'(count) / error_sum);
endfunction

always @(posedge clk) begin : data_snr
  real square;
  if (rst_n && dut.slicer.valid) begin
    if (dut.slicer.data) begin
      square = real'($signed(dut.slicer.err)) * real'($signed(dut.slicer.err));
      if (!last_slicer_data) begin
        data_entries++;
        entry_error_sum = 0.0;
        entry_count = 0;
      end
      if (entry_count < EntrySnrSymbols) begin
        entry_error_sum += square;
        entry_count++;
        if (entry_count == EntrySnrSymbols) begin
          entry_snr.push_back(data_snr_db(entry_error_sum, entry_count));
        end
      end
      whole_error_sum += square;
      whole_count++;
    end
    last_slicer_data = dut.slicer.data;
  end
end

// both figures of this end and GATE_EXPIRED, read over APB
task automatic data_snr_figures(input string label, output real entry_db, output real whole_db,
                                output bit gate_bit);
  logic [31:0] status;
  real lowest;
  apb_read(addr_status, status);
  gate_bit = status[StatusGateExpired];
  lowest = 999.0;
  foreach (entry_snr[i]) if (entry_snr[i] < lowest) lowest = entry_snr[i];
  entry_db = entry_snr.size() > 0 ? lowest : -999.0;
  whole_db = data_snr_db(whole_error_sum, whole_count);
  $display(
      "SNR %s: slicer SNR %0.2f dB over the first %0d DATA symbols (lowest of %0d of %0d entries), %0.2f dB over all %0d DATA symbols, GATE_EXPIRED %0d",
      label, entry_db, EntrySnrSymbols, entry_snr.size(), data_entries, whole_db, whole_count, gate_bit);
endtask

// Both figures against 22 dB. Every DATA entry that was followed by 2,000 DATA
// symbols is held to it, and at least one must have been.
task automatic check_data_snr(input string label, output real entry_db, output real whole_db,
                              output bit gate_bit);
  data_snr_figures(label, entry_db, whole_db, gate_bit);
  tb_check(entry_snr.size() > 0, $sformatf(
           "%s: no DATA entry was followed by %0d DATA symbols", label, EntrySnrSymbols));
  foreach (entry_snr[i]) begin
    tb_check(entry_snr[i] >= SnrTargetDb, $sformatf(
             "%s: slicer SNR %0.2f dB over the first %0d DATA symbols of a DATA entry, below %0.1f dB",
             label, entry_snr[i], EntrySnrSymbols, SnrTargetDb));
  end
  tb_check(whole_db >= SnrTargetDb, $sformatf(
           "%s: slicer SNR %0.2f dB over all %0d DATA symbols, below %0.1f dB", label, whole_db,
           whole_count, SnrTargetDb));
endtask
