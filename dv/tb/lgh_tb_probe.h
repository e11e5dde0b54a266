// ----------------------------------------------------------------------------
// lgh_tb_probe.h
// Internal signals read from one block
// ----------------------------------------------------------------------------

#pragma once

#include "lgh_tb_home.h"

class Vlgh_lsu;

namespace lgh {

void ReadHoldProbe(const Vlgh_lsu* model, HoldProbe* probe);

}  // namespace lgh
