# Synthesis commands
