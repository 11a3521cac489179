#define TOP_BITS 48
#define TOP_LAST 4
#include "top_space.S"
