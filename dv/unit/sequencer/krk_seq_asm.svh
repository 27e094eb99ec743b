// Sequencer instruction encoders for testbenches

`ifndef KRK_SEQ_ASM_SVH
`define KRK_SEQ_ASM_SVH

// The encoders take int arguments and keep only the width of each field
/* verilator lint_off UNUSEDSIGNAL */

function automatic logic [63:0] asm_nop();
  return '0;
endfunction

function automatic logic [63:0] asm_halt();
  instr_jump_t instr = '0;
  instr.op = OP_HALT;
  return instr;
endfunction

function automatic logic [63:0] asm_jump(int target);
  instr_jump_t instr = '0;
  instr.op = OP_JUMP;
  instr.target = PC_W'(target);
  return instr;
endfunction

function automatic logic [63:0] asm_branch(branch_cond_e cond, int rs, int rt, int mask, int value,
                                           int target);
  instr_branch_t instr = '0;
  instr.op = OP_BRANCH;
  instr.cond = cond;
  instr.rs = 4'(rs);
  instr.rt = 4'(rt);
  instr.mask = 16'(mask);
  instr.value = 16'(value);
  instr.target = PC_W'(target);
  return instr;
endfunction

function automatic logic [63:0] asm_dbnz(int rs, int target);
  instr_dbnz_t instr = '0;
  instr.op = OP_DBNZ;
  instr.rs = 4'(rs);
  instr.target = PC_W'(target);
  return instr;
endfunction

function automatic logic [63:0] asm_alu(alu_func_e func, int rd, int rs, int rt);
  instr_alu_t instr = '0;
  instr.op = OP_ALU;
  instr.func = func;
  instr.rd = 4'(rd);
  instr.rs = 4'(rs);
  instr.rt = 4'(rt);
  return instr;
endfunction

function automatic logic [63:0] asm_alui(alu_func_e func, int rd, int rs, logic [31:0] imm);
  instr_alui_t instr = '0;
  instr.op = OP_ALUI;
  instr.func = func;
  instr.rd = 4'(rd);
  instr.rs = 4'(rs);
  instr.imm = imm;
  return instr;
endfunction

// Load an immediate
function automatic logic [63:0] asm_li(int rd, logic [31:0] imm);
  return asm_alui(ALU_ADD, rd, 0, imm);
endfunction

function automatic logic [63:0] asm_advance(logic [31:0] cycles, int phase);
  instr_advance_t instr = '0;
  instr.op = OP_ADVANCE;
  instr.cycles = cycles;
  instr.phase = 3'(phase);
  return instr;
endfunction

function automatic logic [63:0] asm_advance_r(int rs);
  instr_advance_t instr = '0;
  instr.op = OP_ADVANCE_R;
  instr.rs = 4'(rs);
  return instr;
endfunction

function automatic logic [63:0] asm_cursor_sync(logic [31:0] margin);
  instr_advance_t instr = '0;
  instr.op = OP_CURSOR_SYNC;
  instr.cycles = margin;
  return instr;
endfunction

function automatic logic [63:0] asm_play(int wave, int amplitude, int frame, int id, int period_reg,
                                         int offset, bit pred_enable = 0, bit pred_negate = 0,
                                         int pred_reg = 0, int pred_state = 0);
  instr_play_t instr = '0;
  instr.op = OP_PLAY;
  instr.wave = WAVE_W'(wave);
  instr.amplitude = AMP_W'(amplitude);
  instr.frame = FRAME_SEL_W'(frame);
  instr.id = 8'(id);
  instr.period_reg = 4'(period_reg);
  instr.pred_enable = pred_enable;
  instr.pred_negate = pred_negate;
  instr.pred_reg = 4'(pred_reg);
  instr.pred_state = 2'(pred_state);
  instr.offset = 10'(offset);
  return instr;
endfunction

function automatic logic [63:0] asm_acquire(int serial, int length, int base, int id,
                                            int period_reg, int offset, bit arm_enable = 0,
                                            int arm_slot = 0);
  instr_acquire_t instr = '0;
  instr.op = OP_ACQUIRE;
  instr.serial = SERIAL_W'(serial);
  instr.length = LENGTH_W'(length);
  instr.base = BASE_W'(base);
  instr.id = 8'(id);
  instr.period_reg = 4'(period_reg);
  instr.arm_enable = arm_enable;
  instr.arm_slot = SLOT_W'(arm_slot);
  instr.offset = 12'(offset);
  return instr;
endfunction

function automatic logic [63:0] asm_cancel(int id, bit acquire, bit trigger);
  instr_cancel_t instr = '0;
  instr.op = OP_CANCEL;
  instr.id = 8'(id);
  instr.cancel_acquire = acquire;
  instr.cancel_trigger = trigger;
  return instr;
endfunction

function automatic logic [63:0] asm_frame_add(int frame, int imm);
  instr_frame_t instr = '0;
  instr.op = OP_FRAME_ADD;
  instr.frame = FRAME_SEL_W'(frame);
  instr.imm = 16'(imm);
  return instr;
endfunction

function automatic logic [63:0] asm_frame_add_r(int frame, int rs);
  instr_frame_t instr = '0;
  instr.op = OP_FRAME_ADD_R;
  instr.frame = FRAME_SEL_W'(frame);
  instr.rs = 4'(rs);
  return instr;
endfunction

function automatic logic [63:0] asm_arm(int slot, int kind, int index, int serial,
                                        logic [31:0] offset);
  instr_arm_t instr = '0;
  instr.op = OP_ARM;
  instr.slot = SLOT_W'(slot);
  instr.kind = source_kind_e'(kind);
  instr.index = CHANNEL_W'(index);
  instr.serial = SERIAL_W'(serial);
  instr.offset = offset;
  return instr;
endfunction

// The local and remote masks are in registers rs and rt
function automatic logic [63:0] asm_arm_parity(int unit, int slot, int rs, int rt, int offset);
  instr_arm_parity_t instr = '0;
  instr.op = OP_ARM_PARITY;
  instr.unit = PARITY_W'(unit);
  instr.slot = SLOT_W'(slot);
  instr.rs = 4'(rs);
  instr.rt = 4'(rt);
  instr.offset = 16'(offset);
  return instr;
endfunction

function automatic logic [63:0] asm_wait(int slot, int rd, int default_state,
                                         logic [31:0] timeout);
  instr_wait_t instr = '0;
  instr.op = OP_WAIT;
  instr.slot = SLOT_W'(slot);
  instr.rd = 4'(rd);
  instr.default_state = 2'(default_state);
  instr.timeout = timeout;
  return instr;
endfunction

// The sequencer mask is in register rs
function automatic logic [63:0] asm_barrier(int rs, int rd, logic [31:0] timeout);
  instr_barrier_t instr = '0;
  instr.op = OP_BARRIER;
  instr.rs = 4'(rs);
  instr.rd = 4'(rd);
  instr.timeout = timeout;
  return instr;
endfunction

/* verilator lint_on UNUSEDSIGNAL */

`endif
