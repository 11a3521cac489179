#define TOP_BITS 39
#define TOP_LAST 4
#define TOP_UPPER
#include "top_space.S"
