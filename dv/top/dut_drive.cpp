// Drive-only chip ports

#include "Vkrk_drive.h"
#include "dut_ports.h"

namespace krk {

std::unique_ptr<DutPorts> make_drive_ports(VerilatedContext* context, const char* name) {
  return std::make_unique<TopPorts<Vkrk_drive, false>>(context, name);
}

}  // namespace krk
