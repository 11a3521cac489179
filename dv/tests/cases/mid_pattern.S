#define ROUNDS 400
#define SPAN 100
#include "long_pattern.S"
