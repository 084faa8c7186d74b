// A first droop on the package PDN with LDO_HEADROOM at the dropout plus the droop's depth before
// the edge-5 bypass: every regulating lane of the domain holds its setpoint and bypasses at edge 5
#include "ldo_util.h"

WK_SCENARIO(ldo_rail_hold,
            "a first droop on the 37.5 MHz, Q 6 package PDN with the LDO rails coupled and LDO_HEADROOM at the "
            "dropout plus the depth the droop reaches before the edge-5 bypass: every regulating lane of the domain "
            "holds its setpoint, bypasses at edge 5 and never faults; the per-core rule judged at every edge",
            400000) {
  wk::rail_droop::run(ctx, true);
}
