#define TOP_BITS 48
#define TOP_LAST 4
#define TOP_UPPER
#include "top_space.S"
