// The fence.i program with the fills three windows after each fence.i

#define FILLER_WINDOWS 3
#include "uop_fence_fill.S"
