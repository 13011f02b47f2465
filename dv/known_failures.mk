# each name here has a line in the README's known issues
KNOWN_FAILURES :=
