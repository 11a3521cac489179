#define TOP_BITS 48
#define TOP_LAST 6
#include "top_space.S"
