// Latency cases with redirects that miss the micro-op cache

#define LATENCY_MISSES
#include "latency_cases.S"
