// Register map as the testbench sees it: offsets from the C header, fields from the specification

typedef enum int {
  AccRo,
  AccRw,
  AccW1c,
  AccWo
} tb_access_e;

typedef struct {
  string name;
  int addr;
  tb_access_e access;
  logic [31:0] reset_value;
  logic [31:0] reset_known;
  logic [31:0] read_mask;
  logic [31:0] write_mask;
} tb_reg_t;

tb_reg_t regs[$];
bit no_tail_block;

int addr_id;
int addr_ctrl;
int addr_train;
int addr_status;
int addr_irq_status;
int addr_irq_enable;
int addr_tdr;
int addr_tdr_start;
int addr_quiet;
int addr_resid;
int addr_clip;
int addr_converge;
int addr_mse_thr;
int addr_backoff;
int addr_ec_gear;
int addr_ffe_gear;
int addr_dfe_gear;
int addr_timing;
int addr_step;
int addr_agc;
int addr_agc_dc;
int addr_mse;
int addr_pn_seed;
int addr_coef_sel;
int addr_coef_data;
int addr_dc_cfg;
int addr_peer;
int addr_data_gate;
int addr_tail;
int addr_tail_gain;

function automatic int add_reg(string name, tb_access_e access, logic [31:0] reset_value,
                               logic [31:0] reset_known, logic [31:0] read_mask,
                               logic [31:0] write_mask);
  tb_reg_t entry;
  int header_reset;
  entry.name = name;
  entry.addr = hek_dpi_const(name);
  entry.access = access;
  entry.reset_value = reset_value;
  entry.reset_known = reset_known;
  entry.read_mask = read_mask;
  entry.write_mask = write_mask;
  if (entry.addr < 0 || entry.addr > 255 || entry.addr[1:0] != 2'b00) begin
    tb_error($sformatf("register header gives no usable offset for %s", name));
  end
  if (hek_dpi_find({name, "_RESET"}, header_reset) != 0) begin
    tb_check((header_reset & reset_known) == (reset_value & reset_known), $sformatf(
             "%s: the header resets to 0x%08x, the specification to 0x%08x",
             name,
             header_reset,
             reset_value
             ));
  end
  regs.push_back(entry);
  return entry.addr;
endfunction

// Reset values and field masks are typed in from the register map of the
// specification. A field whose reset value the specification leaves open is
// left out of reset_known and checked only against the model.
function automatic void regs_init();
  addr_id = add_reg("HEK_ID", AccRo, 32'h4845_4B01, '1, '1, '0);
  addr_ctrl = add_reg("HEK_CTRL", AccRw, 32'h0000_3100, '1, 32'h0000_F71F, 32'h0000_F71F);
  addr_train = add_reg("HEK_TRAIN", AccRw, 32'h0000_0030, '1, 32'h0000_0030, 32'h0000_0033);
  // RETRIES_LEFT has no reset value in the register map
  addr_status = add_reg("HEK_STATUS", AccRo, 32'h0, 32'hFFFF_FFCF, 32'h0003_073F, '0);
  addr_irq_status = add_reg("HEK_IRQ_STATUS", AccW1c, 32'h0, '1, 32'h0000_00FF, 32'h0000_00FF);
  addr_irq_enable = add_reg("HEK_IRQ_ENABLE", AccRw, 32'h0, '1, 32'h0000_00FF, 32'h0000_00FF);
  addr_tdr = add_reg("HEK_TDR", AccRo, 32'h0000_00FF, '1, 32'hFFFF_F0FF, '0);
  addr_tdr_start = add_reg("HEK_TDR_START", AccRw, 32'h8, '1, 32'hFF, 32'hFF);
  addr_quiet = add_reg("HEK_QUIET", AccRw, 32'h4008_0010, '1, '1, '1);
  addr_resid = add_reg("HEK_RESID", AccRw, 32'h007A_0040, '1, 32'h00FF_FFFF, 32'h00FF_FFFF);
  addr_clip = add_reg("HEK_CLIP", AccRw, 32'h10, '1, 32'hFFFF, 32'hFFFF);
  addr_converge = add_reg("HEK_CONVERGE", AccRw, 32'h0040_0A30, '1, 32'h00FF_0FFF, 32'h00FF_0FFF);
  addr_mse_thr = add_reg("HEK_MSE_THR", AccRw, 32'h4000_1000, '1, '1, '1);
  addr_backoff = add_reg("HEK_BACKOFF", AccRw, 32'h4004_ACE1, '1, 32'hFF07_FFFF, 32'hFF07_FFFF);
  addr_ec_gear = add_reg("HEK_EC_GEAR", AccRw, 32'h000D_CCAB, '1, 32'h00FF_FFFF, 32'h00FF_FFFF);
  addr_ffe_gear = add_reg("HEK_FFE_GEAR", AccRw, 32'h0006_C4A2, '1, 32'h00FF_FFFF, 32'h00FF_FFFF);
  addr_dfe_gear = add_reg("HEK_DFE_GEAR", AccRw, 32'h0006_C4A2, '1, 32'h00FF_FFFF, 32'h00FF_FFFF);
  addr_timing = add_reg("HEK_TIMING", AccRw, 32'h0000_0D03, '1, 32'h0F0F, 32'h0F0F);
  addr_step = add_reg("HEK_STEP", AccWo, 32'h0, '1, 32'h0, 32'h3);
  addr_agc = add_reg("HEK_AGC", AccRw, 32'h01F4_4010, '1, 32'h03FF_FF3F, 32'h03FF_FF3F);
  // the AGC code has no reset value, dc resets to 0
  addr_agc_dc = add_reg("HEK_AGC_DC", AccRo, 32'h0, 32'hFFFF_FFC0, 32'hFFFF_F03F, '0);
  // mse has no reset value, it is set at the first CONVERGE slot
  addr_mse = add_reg("HEK_MSE", AccRo, 32'h0, 32'hFFF0_0000, 32'h000F_FFFF, '0);
  addr_pn_seed = add_reg("HEK_PN_SEED", AccRw, 32'h0089, '1, 32'h7FFF, 32'h7FFF);
  addr_coef_sel = add_reg("HEK_COEF_SEL", AccRw, 32'h0, '1, 32'h03FF, 32'h03FF);
  // nothing is captured at reset, so VALID is clear and DATA is open
  addr_coef_data = add_reg("HEK_COEF_DATA", AccRo, 32'h0, 32'hFFF0_0000, 32'h800F_FFFF, '0);
  addr_dc_cfg = add_reg("HEK_DC_CFG", AccRw, 32'hE, '1, 32'hF, 32'hF);
  addr_peer = add_reg("HEK_PEER", AccRw, 32'h0020_4224, '1, 32'h00FF_F3FF, 32'h00FF_F3FF);
  addr_data_gate = add_reg("HEK_DATA_GATE", AccRw, 32'h0080_01B7, '1, 32'h00FF_FFFF, 32'h00FF_FFFF);
  if (no_tail_block) begin
    addr_tail = hek_dpi_const("HEK_TAIL");
    addr_tail_gain = hek_dpi_const("HEK_TAIL_GAIN");
  end else begin
    addr_tail = add_reg("HEK_TAIL", AccRw, 32'h0001_2105, '1, 32'h0001_F10F, 32'h0001_F10F);
    addr_tail_gain = add_reg("HEK_TAIL_GAIN", AccRo, 32'h0, '1, '1, '0);
  end
endfunction

function automatic int reg_index(int addr);
  foreach (regs[i]) begin
    if (regs[i].addr == (addr & 32'hFC)) return i;
  end
  return -1;
endfunction

// expected PSLVERR of a completed setup-and-access transfer
function automatic bit access_error(int addr, bit write);
  int index;
  index = reg_index(addr);
  if (index < 0) return 1'b1;
  return write && regs[index].access == AccRo;
endfunction
