#define TOP_BITS 39
#define TOP_LAST 6
#include "top_space.S"
