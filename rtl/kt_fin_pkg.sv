// Programs of the final arithmetic's recurrence units
package kt_fin_pkg;

  // wide registers
  localparam int unsigned WIDE_W = 320;
  localparam int unsigned WIDE_PIECE_W = 64;
  localparam int unsigned WIDE_PIECES = WIDE_W / WIDE_PIECE_W;
  localparam int unsigned MUL_LIMB_W = 16;
  localparam int unsigned MUL_X_W = 192;
  localparam int unsigned MUL_ROWS_MAX = MUL_X_W / MUL_LIMB_W;
  localparam int unsigned ROWS_W = $clog2(MUL_ROWS_MAX + 1);
  localparam int unsigned REGS = 10;
  // widths that the programs need from each register: R1 and R2 hold the
  // residual's 306-bit operands, R9 the 217-bit NOM * Dxt
  localparam int unsigned REG_BITS[REGS] = '{64, 320, 320, 192, 192, 192, 64, 64, 192, 256};
  localparam int unsigned REG_IDX_W = 4;
  localparam int unsigned EXTRA_W = 8;

  // quotients: 56 bits for a binary64, 66 for the deviation, 112 under a square root
  localparam int unsigned QUOT_W = 112;
  localparam int unsigned QUOT_ROUND_W = 66;
  localparam int unsigned ROOT_W = QUOT_W / 2;
  localparam logic [5:0] STEPS_BINARY64 = 6'd28;
  localparam logic [5:0] STEPS_FIXED = 6'd33;
  localparam logic [5:0] STEPS_ROOT = 6'd56;

  typedef enum logic [REG_IDX_W-1:0] {
    R0    = 4'd0,
    R1    = 4'd1,
    R2    = 4'd2,
    R3    = 4'd3,
    R4    = 4'd4,
    R5    = 4'd5,
    R6    = 4'd6,
    R7    = 4'd7,
    R8    = 4'd8,
    R9    = 4'd9,
    RONE  = 4'd14,
    RZERO = 4'd15
  } reg_e;

  // result slots of a quotient
  typedef enum logic [REG_IDX_W-1:0] {
    SLOT_VALUE0     = 4'd0,
    SLOT_VALUE1     = 4'd1,
    SLOT_DEVIATION  = 4'd2,
    SLOT_DELTA_TIME = 4'd3
  } slot_e;

  typedef enum logic [2:0] {
    OP_END,
    OP_MUL,
    OP_SUB,
    OP_ABS,
    OP_QUO
  } op_e;

  typedef enum logic [1:0] {
    FMT_BINARY64,
    FMT_FIXED,
    FMT_ROOT
  } fmt_e;

  typedef struct packed {
    op_e                       op;
    logic [REG_IDX_W-1:0]      dst;
    reg_e                      src_a;
    reg_e                      src_b;
    logic [ROWS_W-1:0]         rows;
    fmt_e                      fmt;
    logic                      negate;
    logic signed [EXTRA_W-1:0] extra;
  } instr_t;

  typedef enum logic [2:0] {
    PROG_PASS,
    PROG_RECIP,
    PROG_RATIO,
    PROG_PULSE,
    PROG_TOTAL,
    PROG_REGRESSION,
    PROG_INTERVAL,
    PROG_STATS
  } prog_e;

  localparam int unsigned PC_W = 5;

  function automatic instr_t mul(reg_e dst, reg_e x, reg_e y, logic [ROWS_W-1:0] rows);
    return
    '{
        op: OP_MUL,
        dst: REG_IDX_W'(dst),
        src_a: x,
        src_b: y,
        rows: rows,
        fmt: FMT_BINARY64,
        negate: 1'b0,
        extra: '0
    }
    ;
  endfunction

  function automatic instr_t sub(reg_e dst, reg_e a, reg_e b);
    return
    '{
        op: OP_SUB,
        dst: REG_IDX_W'(dst),
        src_a: a,
        src_b: b,
        rows: '0,
        fmt: FMT_BINARY64,
        negate: 1'b0,
        extra: '0
    }
    ;
  endfunction

  // dst = |a|, and the sign is kept for a later negated quotient
  function automatic instr_t abs(reg_e dst, reg_e a);
    return
    '{
        op: OP_ABS,
        dst: REG_IDX_W'(dst),
        src_a: a,
        src_b: RZERO,
        rows: '0,
        fmt: FMT_BINARY64,
        negate: 1'b0,
        extra: '0
    }
    ;
  endfunction

  // slot = num / den * 2^extra, or its square root
  function automatic instr_t quo(slot_e slot, reg_e num, reg_e den, fmt_e fmt,
                                 logic signed [EXTRA_W-1:0] extra, logic negate = 1'b0);
    return
    '{
        op: OP_QUO,
        dst: REG_IDX_W'(slot),
        src_a: num,
        src_b: den,
        rows: '0,
        fmt: fmt,
        negate: negate,
        extra: extra
    }
    ;
  endfunction

  function automatic instr_t stop();
    return
    '{
        op: OP_END,
        dst: '0,
        src_a: RZERO,
        src_b: RZERO,
        rows: '0,
        fmt: FMT_BINARY64,
        negate: 1'b0,
        extra: '0
    }
    ;
  endfunction

  // Register use at load. Kind 1: R0 dn, R1 dt or sum_width sign-extended, R2 dn_B or n,
  // R3 dt_B, R4 sum_period, R6 F, R7 NOM. Kind 2: R0 N, R1 Sx, R2 St, R3 Sxx, R4 Sxt, R5 Stt, R6 F, R7 NOM.
  // Kind 3: R0 k, R1 Sv sign-extended, R2 Svv, R3 Sdd. A multiply's x operand must fit 192 bits
  // and its y operand the given number of 16-bit rows.
  function automatic instr_t program_step(prog_e prog, logic [PC_W-1:0] pc);
    instr_t code[32];
    for (int i = 0; i < 32; i++) code[i] = stop();
    unique case (prog)
      PROG_RECIP: begin
        code[0] = mul(R8, R0, R6, 2);
        code[1] = quo(SLOT_VALUE0, R8, R1, FMT_BINARY64, 16);
        code[2] = mul(R9, R1, R7, 4);
        code[3] = quo(SLOT_VALUE1, R1, R8, FMT_BINARY64, -16);
        code[4] = quo(SLOT_DEVIATION, R8, R9, FMT_FIXED, 80);
      end
      PROG_RATIO: begin
        code[0] = mul(R8, R3, R0, 3);
        code[1] = mul(R4, R1, R2, 3);
        code[2] = quo(SLOT_VALUE0, R8, R4, FMT_BINARY64, 0);
        code[3] = mul(R9, R4, R7, 4);
        code[4] = quo(SLOT_VALUE1, R4, R8, FMT_BINARY64, 0);
        code[5] = quo(SLOT_DEVIATION, R8, R9, FMT_FIXED, 64);
      end
      PROG_PULSE: begin
        code[0] = abs(R1, R1);
        code[1] = quo(SLOT_VALUE1, R1, R4, FMT_BINARY64, 0, 1'b1);
        code[2] = mul(R8, R6, R2, 3);
        code[3] = quo(SLOT_VALUE0, R1, R8, FMT_BINARY64, -16, 1'b1);
      end
      PROG_TOTAL: begin
        code[0] = quo(SLOT_VALUE0, R0, RONE, FMT_BINARY64, 0);
        code[1] = quo(SLOT_VALUE1, R1, R6, FMT_BINARY64, -16);
      end
      // Quotients start as soon as their operands exist and run while the
      // later operands are formed. A register that a started quotient reads
      // may be written again from the next instruction on.
      PROG_REGRESSION: begin
        // Dxx, Dxt, X = F * Dxx
        code[0]  = mul(R8, R3, R0, 2);
        code[1]  = mul(R9, R1, R1, 5);
        code[2]  = sub(R3, R8, R9);
        code[3]  = mul(R8, R4, R0, 2);
        code[4]  = mul(R9, R2, R1, 5);
        code[5]  = sub(R4, R8, R9);
        code[6]  = mul(R8, R3, R6, 2);
        code[7]  = quo(SLOT_VALUE0, R8, R4, FMT_BINARY64, 16);
        // NOM * Dxt and Dtt
        code[8]  = mul(R9, R4, R7, 4);
        code[9]  = mul(R1, R5, R0, 2);
        code[10] = mul(R5, R2, R2, 6);
        code[11] = sub(R5, R1, R5);
        code[12] = quo(SLOT_VALUE1, R4, R8, FMT_BINARY64, -16);
        // residual numerator and denominator
        code[13] = mul(R1, R5, R3, 9);
        code[14] = mul(R2, R4, R4, 10);
        code[15] = sub(R1, R1, R2);
        code[16] = quo(SLOT_DEVIATION, R8, R9, FMT_FIXED, 80);
        code[17] = mul(R2, R0, R0, 2);
        code[18] = mul(R2, R3, R2, 4);
        code[19] = quo(SLOT_DELTA_TIME, R1, R2, FMT_ROOT, 0);
      end
      PROG_INTERVAL: begin
        // N counts the gate's zero placeholder sample too
        code[0]  = sub(R0, R0, RONE);
        code[1]  = mul(R8, R6, R0, 2);
        code[2]  = quo(SLOT_VALUE0, R2, R8, FMT_BINARY64, -16);
        code[3]  = mul(R8, R5, R0, 2);
        code[4]  = mul(R9, R2, R2, 6);
        code[5]  = sub(R5, R8, R9);
        code[6]  = sub(R1, R0, RONE);
        code[7]  = mul(R8, R0, R1, 2);
        code[8]  = mul(R9, R6, R6, 2);
        code[9]  = mul(R3, R8, R9, 4);
        code[10] = quo(SLOT_VALUE1, R5, R3, FMT_ROOT, -32);
      end
      PROG_STATS: begin
        code[0] = abs(R1, R1);
        code[1] = quo(SLOT_VALUE0, R1, R0, FMT_BINARY64, 0, 1'b1);
        code[2] = mul(R8, R2, R0, 2);
        code[3] = mul(R9, R1, R1, 5);
        code[4] = sub(R4, R8, R9);
        code[5] = sub(R5, R0, RONE);
        code[6] = mul(R8, R0, R5, 2);
        code[7] = quo(SLOT_VALUE1, R4, R8, FMT_ROOT, 0);
        code[8] = quo(SLOT_DEVIATION, R3, R5, FMT_ROOT, -1);
      end
      default: ;
    endcase
    return code[pc];
  endfunction

endpackage
