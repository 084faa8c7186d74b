// The first droop of ldo_rail_hold with one code less of LDO_HEADROOM than the droop's depth before
// the edge-5 bypass: the lanes drop out, raise their fault pins, stall, log and interrupt
#include "ldo_util.h"

WK_SCENARIO(ldo_rail_dropout,
            "the first droop of ldo_rail_hold with LDO_HEADROOM one code short of the dropout plus the depth before "
            "the edge-5 bypass: the lanes at that trim drop out and raise their fault pins in the cycle they lose "
            "regulation, and the block stalls them, sets the sticky bits, logs each and raises the interrupt; the "
            "per-core rule judged at every edge with its fault exemption",
            400000) {
  wk::rail_droop::run(ctx, false);
}
