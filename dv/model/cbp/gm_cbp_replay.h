#ifndef GM_CBP_REPLAY_H
#define GM_CBP_REPLAY_H

#include <cstdint>
#include <vector>

#include "gm_refmodel.h"
#include "gm_trace.h"

namespace gm {

// flags of the conditional steps that the model of the conditional predictor mispredicts on the
// ideal block partition, with the lookup of the hardware (ahead) or from the block itself and its
// whole history, trained a fixed number of blocks after each prediction as make accuracy does
std::vector<uint8_t> cbp_replay(const std::vector<Step> &steps, const std::vector<ArchBlock> &blocks, bool ahead);

}  // namespace gm

#endif
