#define DEPTH 8
#include "ras_fill.S"
