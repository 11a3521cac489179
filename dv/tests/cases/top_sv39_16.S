#define TOP_BITS 39
#define TOP_LAST 2
#include "top_space.S"
