// Report slot backdoor

// Each slot holds an entry's codeword in the low bits of one macro column. The
// including testbench names its report table u_report.

// Read the stored codeword of a slot entry
function automatic logic [`ELD_SLOT_DATA_W+`ELD_SLOT_CHECK_W-1:0] report_raw_read(int slot,
                                                                                  int addr);
  logic [63:0] row;
  if (slot == 0) begin
    row = u_report.u_slots.g_slot[0].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr];
  end else begin
    row = u_report.u_slots.g_slot[1].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr];
  end
  return row[`ELD_SLOT_DATA_W+`ELD_SLOT_CHECK_W-1:0];
endfunction

// Flip one bit of a slot entry's codeword
task automatic report_raw_flip(int slot, int addr, int position);
  if (slot == 0) begin
    u_report.u_slots.g_slot[0].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position] =
        !u_report.u_slots.g_slot[0].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position];
  end else begin
    u_report.u_slots.g_slot[1].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position] =
        !u_report.u_slots.g_slot[1].u_ctrl.u_ram.g_macros.g_row[0].g_col[0].g_small.u_macro.mem[addr][position];
  end
endtask
