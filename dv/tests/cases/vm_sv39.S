#define VM_LEVELS 3
#include "vm_common.S"
