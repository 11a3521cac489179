#include "gm_cbp_replay.h"

#include <array>
#include <deque>

#include "gm_cbp_model.h"
#include "gm_rv.h"

namespace gm {

namespace {

// blocks between a prediction and its training, as make accuracy replays the model
constexpr unsigned kTrainingDelay = 18;
constexpr size_t kHistoryKept = 600;

unsigned slot_type(Cti cti) {
  switch (cti) {
    case Cti::cond: return 0;
    case Cti::jump: return 1;
    case Cti::call: return 2;
    case Cti::ret: return 3;
    case Cti::ijmp: return 4;
    case Cti::icall: return 5;
    default: return 7;
  }
}

}  // namespace

std::vector<uint8_t> cbp_replay(const std::vector<Step> &steps, const std::vector<ArchBlock> &blocks,
                                        bool ahead) {
  std::vector<uint8_t> wrong(steps.size(), 0);
  CbpModel model(!ahead);
  CbpConfig config;
  std::deque<uint8_t> history;
  std::deque<CbpRecord> pending;
  std::vector<std::array<CbpFold, kTables>> folds;
  for (size_t k = 0; k < blocks.size(); k++) {
    const ArchBlock &block = blocks[k];
    folds.push_back(cbp_fold_history(history, ahead));
    CbpMeta meta;
    if (!ahead) {
      meta = model.predict_plain(block.start, folds[k], config);
    } else if (k >= 4) {
      const uint64_t flying[4] = {blocks[k - 3].start, blocks[k - 2].start, blocks[k - 1].start, block.start};
      meta = model.predict(blocks[k - 4].start, folds[k - 4], flying, config);
    }

    CbpRecord record;
    record.owner = config.owner;
    record.pdiv = true;
    record.meta = meta;
    unsigned ctis = 0;
    for (size_t i = block.first_step; i < block.first_step + block.instructions; i++) {
      Insn insn = decode(steps[i].bits);
      if (!is_cti(insn.cti)) continue;
      uint64_t next = steps[i].pc + insn.length;
      bool taken = i + 1 < steps.size() && steps[i + 1].pc != next;
      unsigned slot = (ctis == 0 && insn.cti == Cti::cond) ? 0 : 1;
      unsigned offset = unsigned((next - 2 - block.start) / 2);
      ctis++;
      record.pdi |= ((1u << 7) | (slot_type(insn.cti) << 4) | (offset & 15)) << (8 * slot);
      record.rvalid |= 1u << slot;
      record.rtaken |= unsigned(taken) << slot;
      if (insn.cti != Cti::cond) continue;
      if (((meta.taken >> slot) & 1) != unsigned(taken)) wrong[i] = 1;
      history.push_front(taken);
    }
    while (history.size() > kHistoryKept) history.pop_back();

    pending.push_back(record);
    if (pending.size() > kTrainingDelay) {
      model.train_now(pending.front(), config);
      pending.pop_front();
    }
  }
  return wrong;
}

}  // namespace gm
