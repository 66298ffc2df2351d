#include "Vtb_eel_core__Dpi.h"
#include "verilated.h"

int tb_reported_errors() { return Verilated::threadContextp()->errorCount(); }
