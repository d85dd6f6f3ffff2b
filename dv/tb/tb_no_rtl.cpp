// Stand-ins for the model-only build, which has no verilated top
#include "tb_bench.h"

namespace tb {

RtlEndpointBase* make_rtl_endpoint(World&, int, const PortConfig&, Scoreboard&, uint64_t) { return nullptr; }
ClockDriver* make_clock(uint64_t, const std::string&) { return nullptr; }

}  // namespace tb
