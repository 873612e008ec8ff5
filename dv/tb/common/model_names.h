#pragma once
#include "decision_model.h"
#include "frontend_model.h"
#include "link_phy.h"
#include "record_model.h"
#include "sched_model.h"

// Model names of the benches that drive a whole build, brought in with one using-directive
namespace sgt_tb::model_names {

using sgt_model::DecisionCounts;
using sgt_model::DecisionModel;
using sgt_model::DecisionOutcome;
using sgt_model::DecisionPrim;
using sgt_model::DecisionResult;
using sgt_model::DecisionSettings;
using sgt_model::front::FrontConfig;
using sgt_model::front::FrontendModel;
using sgt_model::front::FrontInputs;
using sgt_model::front::LinkErr;
using sgt_model::front::LinkPhy;
using sgt_model::front::PhyConfig;
using sgt_model::front::PhyPrim;
using sgt_model::front::PhyWord;
namespace sched = sgt_model::sched;
namespace record = sgt_model::record;

}  // namespace sgt_tb::model_names
