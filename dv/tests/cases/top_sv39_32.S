#define TOP_BITS 39
#define TOP_LAST 4
#include "top_space.S"
