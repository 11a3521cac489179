#pragma once
#include <cstdint>

#include "Vgm_ifu.h"
#include "gm_refmodel.h"
#include "gm_tb_signals.h"
#include "verilated.h"

namespace gm {

// one lane of the decode port as the back end takes it
inline Lane decode_lane(const Vgm_ifu &dut, unsigned lane, unsigned idx_width) {
  Lane out;
  out.pc = get_bits(dut.gm_ifu_dec_pc, 64 * lane, 64);
  out.bits = uint32_t(get_bits(dut.gm_ifu_dec_instr, 32 * lane, 32));
  out.rvc = (dut.gm_ifu_dec_rvc >> lane) & 1;
  out.ftq_idx = unsigned(get_bits(dut.gm_ifu_dec_ftq_idx, idx_width * lane, idx_width));
  out.offset = unsigned(get_bits(dut.gm_ifu_dec_offset, 4 * lane, 4));
  out.slot_valid = (dut.gm_ifu_dec_slot_valid >> lane) & 1;
  out.slot = (dut.gm_ifu_dec_slot >> lane) & 1;
  out.pred_taken = (dut.gm_ifu_dec_pred_taken >> lane) & 1;
  out.pred_target = get_bits(dut.gm_ifu_dec_pred_target, 64 * lane, 64);
  out.exc = (dut.gm_ifu_dec_exc >> lane) & 1;
  if (out.exc) {
    out.cause = dut.gm_ifu_dec_exc_cause;
    out.tval = dut.gm_ifu_dec_exc_tval;
  }
  return out;
}

// reset held for five cycles with every port idle; assertions are off for the first two,
// while the registers still hold their start values
inline void reset_block(Vgm_ifu &dut, VerilatedContext &context, uint64_t reset_pc, uint64_t &cycle) {
  dut.clk = 0;
  dut.rst_n = 1;
  dut.eval();
  context.timeInc(1);
  dut.eval();
  dut.rst_n = 0;
  dut.gm_ifu_reset_pc = reset_pc & ((1ull << 56) - 1);
  dut.gm_ifu_psel = 0;
  dut.gm_ifu_penable = 0;
  dut.gm_ifu_pwrite = 0;
  dut.gm_ifu_pstrb = 0xf;
  dut.gm_ifu_pprot = 0;
  dut.gm_ifu_res_valid = 0;
  dut.gm_ifu_cmt_valid = 0;
  dut.gm_ifu_ser_valid = 0;
  dut.gm_ifu_r_valid = 0;
  dut.gm_ifu_ptw_resp_valid = 0;
  dut.gm_ifu_dec_ready = 0;
  dut.gm_ifu_ar_ready = 0;
  dut.gm_ifu_ptw_req_ready = 0;
  dut.gm_ifu_hint_ready = 1;
  context.assertOn(false);
  for (unsigned i = 0; i < 5; i++) {
    if (i == 2) context.assertOn(true);
    dut.clk = 0;
    dut.eval();
    context.timeInc(1);
    dut.clk = 1;
    dut.eval();
    context.timeInc(1);
    cycle++;
  }
  dut.rst_n = 1;
}

// jal x0
inline uint32_t encode_jal(int64_t offset) {
  uint64_t imm = uint64_t(offset);
  return uint32_t(((imm >> 20) & 1) << 31 | ((imm >> 1) & 0x3ff) << 21 | ((imm >> 11) & 1) << 20 |
                  ((imm >> 12) & 0xff) << 12 | 0x6f);
}

// beq x0, x0 is always taken, bne x0, x0 never
inline uint32_t encode_branch(int64_t offset, bool equal) {
  uint64_t imm = uint64_t(offset);
  return uint32_t(((imm >> 12) & 1) << 31 | ((imm >> 5) & 0x3f) << 25 | ((imm >> 1) & 0xf) << 8 |
                  ((imm >> 11) & 1) << 7 | (equal ? 0u : 1u) << 12 | 0x63);
}

}  // namespace gm
