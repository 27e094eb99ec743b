+define+KRK_QUBITS=24
-f rtl/krk_drive.f
