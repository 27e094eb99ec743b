// Full chip ports

#include "Vkrk_full.h"
#include "dut_ports.h"

namespace krk {

std::unique_ptr<DutPorts> make_full_ports(VerilatedContext* context, const char* name) {
  return std::make_unique<TopPorts<Vkrk_full, true>>(context, name);
}

}  // namespace krk
