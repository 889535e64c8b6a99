// Link testbench package: the two-ended line and the end names
package hek_tb2_pkg;

  // two-ended line
  import "DPI-C" function int hek_line_init(
    input string table_path,
    input int seed
  );
  import "DPI-C" function void hek_line_config(
    input int end_index,
    input string key,
    input real value
  );
  import "DPI-C" function void hek_line_drive(
    input int end_index,
    input int dac_strobe,
    input int dac_symbol,
    input int pi_step,
    input int pi_dir
  );
  import "DPI-C" function void hek_line_cycle();
  import "DPI-C" function void hek_line_adc(
    input  int end_index,
    output int adc_strobe,
    output int adc_data
  );
  import "DPI-C" function real hek_line_far_phase(input int end_index);
  import "DPI-C" function int hek_line_pi_steps(input int end_index);
  import "DPI-C" function longint hek_line_launches(input int end_index);
  import "DPI-C" function int hek_line_bad_symbols(input int end_index);

  localparam int NumEnds = 2;
  localparam int EndMaster = 0;
  localparam int EndSlave = 1;

  function automatic string end_name(int end_index);
    return end_index == EndMaster ? "master" : "slave";
  endfunction

  // the last period symbol x[32862] ends an end's own probe
  localparam longint ProbeEndSlot = 32862;

  // PAM3 symbols with equal odds carry 2/3 of the slicer level squared
  function automatic real slicer_snr_db(real error_sum, longint count);
    if (count == 0) return -999.0;
    if (error_sum <= 0.0) return 999.0;
    return 10.0 * $log10((2.0 / 3.0) * 8192.0 * 8192.0 * real'(count) / error_sum);
  endfunction

endpackage
