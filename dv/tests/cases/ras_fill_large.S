#define DEPTH 64
#include "ras_fill.S"
