+define+KRK_QUBITS=4
-f rtl/krk_drive.f
