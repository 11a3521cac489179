#define TOP_BITS 48
#define TOP_LAST 2
#include "top_space.S"
