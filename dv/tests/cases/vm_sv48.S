#define GM_SV48
#include "vm_paging.S"
