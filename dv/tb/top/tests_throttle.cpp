// Throttle tests of the sgt_central bench.
#include "top_bench.h"
