// Waivers for slang, one option per line, each with its reason above it
