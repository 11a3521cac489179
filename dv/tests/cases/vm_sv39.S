#include "vm_paging.S"
